// Proved input credit conservation, restated for simulation
module rvr_fv_inport_credit_chk #(
    parameter integer VCS = 12,
    parameter integer VC_BITS = 4,
    parameter integer LEN_BITS = 4,
    parameter integer CRD_COUNT_BITS = 10,
    parameter integer BUF_CNT_BITS = 10,
    parameter integer BUF_FLITS = 512,
    parameter integer MAX_PKT = 9
) (
    input wire clk,
    input wire rst_n,
    input wire ing_link_s1,
    input wire ing_link_rise,
    input wire [VCS-1:0] cfg_rsv_vc,
    input wire ing_alloc_valid,
    input wire ing_alloc_pool,
    input wire [VC_BITS-1:0] ing_alloc_vc,
    input wire [LEN_BITS-1:0] ing_alloc_len,
    input wire lst_ret_valid_q,
    input wire lst_ret_pool_q,
    input wire [VC_BITS-1:0] lst_ret_vc_q,
    input wire ing_stray_valid,
    input wire ing_stray_pool,
    input wire [VC_BITS-1:0] ing_stray_vc,
    input wire [VCS*LEN_BITS-1:0] crd_rsv_free,
    input wire [BUF_CNT_BITS-1:0] crd_sh_free,
    input wire [VCS*CRD_COUNT_BITS-1:0] pend,
    input wire inp_crd_valid_q,
    input wire [VC_BITS-1:0] inp_crd_vc_q,
    input wire inp_crd_pool_q,
    input wire [CRD_COUNT_BITS-1:0] inp_crd_count_q,
    input wire [CRD_COUNT_BITS-1:0] pend_shared
);

  localparam integer POOLS = VCS + 1;
  localparam integer SHARED_INDEX = VCS;

  function automatic logic pool_hit(input int p, input logic pool, input logic [VC_BITS-1:0] vc);
    return (p == SHARED_INDEX) ? pool == 1'b1 : (pool == 1'b0 && vc == p);
  endfunction

  // Ghosts per pool: credits the sender holds, flits allocated and the pool size taken
  // at the last rising link_up. The sender loses its credits while the link is down.
  logic link_q;
  int sender[POOLS];
  int alloc[POOLS];
  int size[POOLS];
  int alloc_total;
  int set_flits;

  always_comb begin
    alloc_total = 0;
    set_flits   = 0;
    for (int p = 0; p < POOLS; p++) alloc_total += alloc[p];
    for (int p = 0; p < VCS; p++) set_flits += cfg_rsv_vc[p] ? MAX_PKT : 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_q <= 1'b0;
      for (int p = 0; p < POOLS; p++) begin
        sender[p] <= 0;
        alloc[p]  <= 0;
        size[p]   <= (p == SHARED_INDEX) ? BUF_FLITS - VCS * MAX_PKT : MAX_PKT;
      end
    end else begin
      link_q <= ing_link_s1;
      for (int p = 0; p < POOLS; p++) begin
        if (ing_link_rise && alloc_total == 0) begin
          size[p] <= (p == SHARED_INDEX) ? BUF_FLITS - set_flits : (cfg_rsv_vc[p] ? MAX_PKT : 0);
        end
        alloc[p] <= alloc[p] + ((ing_alloc_valid && pool_hit(
            p, ing_alloc_pool, ing_alloc_vc
        )) ? int'(ing_alloc_len) : 0) - ((lst_ret_valid_q && pool_hit(
            p, lst_ret_pool_q, lst_ret_vc_q
        )) ? 1 : 0);
        if (!ing_link_s1) begin
          sender[p] <= 0;
        end else begin
          sender[p] <= sender[p] + ((inp_crd_valid_q && pool_hit(p, inp_crd_pool_q, inp_crd_vc_q)) ?
                                    int'(inp_crd_count_q) : 0) - (
              (ing_alloc_valid && pool_hit(p, ing_alloc_pool, ing_alloc_vc)) ? int'(ing_alloc_len) :
                  0) - ((ing_stray_valid && pool_hit(p, ing_stray_pool, ing_stray_vc)) ? 1 : 0);
        end
      end
    end
  end

  // input contract of the proof
  a_fv_rise :
  assert property (@(posedge clk) disable iff (!rst_n) ing_link_rise == (ing_link_s1 && !link_q));
  a_fv_alloc_up :
  assert property (@(posedge clk) disable iff (!rst_n) ing_alloc_valid |-> ing_link_s1);
  a_fv_stray_up :
  assert property (@(posedge clk) disable iff (!rst_n) ing_stray_valid |-> ing_link_s1);
  a_fv_one_event :
  assert property (@(posedge clk) disable iff (!rst_n) !(ing_alloc_valid && ing_stray_valid));
  a_fv_alloc_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      ing_alloc_valid |-> ing_alloc_len >= 1 && ing_alloc_len <= MAX_PKT);

  genvar g;
  generate
    for (g = 0; g < POOLS; g++) begin : g_pool
      wire [BUF_CNT_BITS-1:0] unit_free;
      wire [CRD_COUNT_BITS-1:0] unit_pend;
      wire alloc_hit = ing_alloc_valid && pool_hit(g, ing_alloc_pool, ing_alloc_vc);
      wire stray_hit = ing_stray_valid && pool_hit(g, ing_stray_pool, ing_stray_vc);
      wire ret_hit = lst_ret_valid_q && pool_hit(g, lst_ret_pool_q, lst_ret_vc_q);
      wire crd_hit = inp_crd_valid_q && pool_hit(g, inp_crd_pool_q, inp_crd_vc_q);

      if (g == SHARED_INDEX) begin : g_shared
        assign unit_free = crd_sh_free;
        assign unit_pend = pend_shared;
      end else begin : g_reserved
        assign unit_free = {{(BUF_CNT_BITS - LEN_BITS) {1'b0}}, crd_rsv_free[g*LEN_BITS+:LEN_BITS]};
        assign unit_pend = pend[g*CRD_COUNT_BITS+:CRD_COUNT_BITS];
      end

      // sender and reader contract
      a_fv_sender_alloc :
      assert property (@(posedge clk) disable iff (!rst_n) alloc_hit |-> sender[g] >= int'(ing_alloc_len));
      a_fv_sender_stray :
      assert property (@(posedge clk) disable iff (!rst_n) stray_hit |-> sender[g] >= 1);
      a_fv_reader_ret :
      assert property (@(posedge clk) disable iff (!rst_n) ret_hit |-> alloc[g] >= 1);

      // conservation
      a_fv_alloc_range :
      assert property (@(posedge clk) disable iff (!rst_n) alloc[g] >= 0 && alloc[g] <= size[g]);
      a_fv_free :
      assert property (@(posedge clk) disable iff (!rst_n) int'(unit_free) == size[g] - alloc[g]);
      a_fv_conserve :
      assert property (@(posedge clk) disable iff (!rst_n)
          link_q && ing_link_s1 |->
          sender[g] + alloc[g] + int'(unit_pend) + (crd_hit ? int'(inp_crd_count_q) : 0) == size[g]);
      a_fv_down :
      assert property (@(posedge clk) disable iff (!rst_n) !link_q |-> sender[g] == 0);
    end
  endgenerate

endmodule

bind rvr_inport_credit rvr_fv_inport_credit_chk #(
    .VCS(VCS),
    .VC_BITS(VC_BITS),
    .LEN_BITS(LEN_BITS),
    .CRD_COUNT_BITS(CRD_COUNT_BITS),
    .BUF_CNT_BITS(BUF_CNT_BITS),
    .BUF_FLITS(BUF_FLITS),
    .MAX_PKT(MAX_PKT)
) u_rvr_fv_inport_credit_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ing_link_s1(ing_link_s1),
    .ing_link_rise(ing_link_rise),
    .cfg_rsv_vc(cfg_rsv_vc),
    .ing_alloc_valid(ing_alloc_valid),
    .ing_alloc_pool(ing_alloc_pool),
    .ing_alloc_vc(ing_alloc_vc),
    .ing_alloc_len(ing_alloc_len),
    .lst_ret_valid_q(lst_ret_valid_q),
    .lst_ret_pool_q(lst_ret_pool_q),
    .lst_ret_vc_q(lst_ret_vc_q),
    .ing_stray_valid(ing_stray_valid),
    .ing_stray_pool(ing_stray_pool),
    .ing_stray_vc(ing_stray_vc),
    .crd_rsv_free(crd_rsv_free),
    .crd_sh_free(crd_sh_free),
    .pend({
      crd_pend_q[11],
      crd_pend_q[10],
      crd_pend_q[9],
      crd_pend_q[8],
      crd_pend_q[7],
      crd_pend_q[6],
      crd_pend_q[5],
      crd_pend_q[4],
      crd_pend_q[3],
      crd_pend_q[2],
      crd_pend_q[1],
      crd_pend_q[0]
    }),
    .inp_crd_valid_q(inp_crd_valid_q),
    .inp_crd_vc_q(inp_crd_vc_q),
    .inp_crd_pool_q(inp_crd_pool_q),
    .inp_crd_count_q(inp_crd_count_q),
    .pend_shared(crd_pend_q[12])
);
