// Buffer space accounting and credit return of the input port. Space is allocated
// per pool at the header and freed flit by flit on the read side; freed flits and
// stray flits add to a pending count per pool, and one message per cycle returns a
// whole pending count. At a rising link_up the pending counts are loaded with the
// free space, which is the advertisement. The per-VC packet counts behind the
// VC-empty vector are kept here too.
module rvr_inport_credit #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    ing_link_s1,
    ing_link_rise,
    cfg_rsv_vc,
    ing_alloc_valid,
    ing_alloc_pool,
    ing_alloc_vc,
    ing_alloc_len,
    lst_ret_valid_q,
    lst_ret_pool_q,
    lst_ret_vc_q,
    ing_stray_valid,
    ing_stray_pool,
    ing_stray_vc,
    crd_rsv_free,
    crd_sh_free,
    inp_crd_valid_q,
    inp_crd_vc_q,
    inp_crd_pool_q,
    inp_crd_count_q,
    ing_hdr_accept,
    lst_drop_valid_q,
    lst_drop_vc_q,
    dep_all,
    inp_vc_empty_q
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"

  localparam integer POOLS = VCS + 1;
  localparam integer SHARED_INDEX = VCS;
  localparam integer POOL_BITS = $clog2(POOLS);
  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer PKT_CNT_BITS = BUF_CNT_BITS + 2;
  localparam [LEN_BITS-1:0] RSV_FLITS = MAX_PKT[LEN_BITS-1:0];
  localparam [BUF_CNT_BITS-1:0] BUF_SIZE = BUF_FLITS[BUF_CNT_BITS-1:0];
  localparam [VCS-1:0] RSV_ALL = {VCS{1'b1}};

  input wire clk;
  input wire rst_n;
  input wire ing_link_s1;
  input wire ing_link_rise;
  input wire [VCS-1:0] cfg_rsv_vc;

  // allocation, frees and stray flits
  input wire ing_alloc_valid;
  input wire ing_alloc_pool;
  input wire [VC_BITS-1:0] ing_alloc_vc;
  input wire [LEN_BITS-1:0] ing_alloc_len;
  input wire lst_ret_valid_q;
  input wire lst_ret_pool_q;
  input wire [VC_BITS-1:0] lst_ret_vc_q;
  input wire ing_stray_valid;
  input wire ing_stray_pool;
  input wire [VC_BITS-1:0] ing_stray_vc;

  // free space
  output reg [VCS*LEN_BITS-1:0] crd_rsv_free;
  output wire [BUF_CNT_BITS-1:0] crd_sh_free;

  // credit channel
  output reg inp_crd_valid_q;
  output reg [VC_BITS-1:0] inp_crd_vc_q;
  output reg inp_crd_pool_q;
  output reg [CRD_COUNT_BITS-1:0] inp_crd_count_q;

  // packets received and not yet gone
  input wire ing_hdr_accept;
  input wire lst_drop_valid_q;
  input wire [VC_BITS-1:0] lst_drop_vc_q;
  input wire [VCS*DEP_BITS-1:0] dep_all;
  output reg [VCS-1:0] inp_vc_empty_q;

  reg [VCS-1:0] crd_rsv_set_q;
  reg [BUF_CNT_BITS-1:0] crd_sh_size_q;
  reg [BUF_CNT_BITS-1:0] crd_alloc_total;
  wire [VCS-1:0] crd_pkt_zero;
  reg [LEN_BITS-1:0] crd_alloc_rsv_q[0:VCS-1];
  reg [BUF_CNT_BITS-1:0] crd_alloc_sh_q;
  reg [CRD_COUNT_BITS-1:0] crd_pend_q[0:POOLS-1];
  reg [POOL_BITS-1:0] crd_ptr_q;
  integer v;
  integer v_1;
  integer v_2;
  integer v_3;

  // reserved set, taken at a rising link_up while the buffer is empty
  reg [3:0] crd_set_count;
  wire crd_empty = (crd_alloc_total == {BUF_CNT_BITS{1'b0}});
  wire crd_take_set = ing_link_rise && crd_empty;
  wire [VCS-1:0] crd_set_now = crd_take_set ? cfg_rsv_vc : crd_rsv_set_q;

  always @(*) begin
    crd_set_count = 4'd0;
    for (v = 0; v < VCS; v = v + 1) begin
      crd_set_count = crd_set_count + {3'd0, crd_set_now[v]};
    end
  end

  // nine reserved flits per VC of the set
  wire [BUF_CNT_BITS-1:0] crd_set_wide = {{(BUF_CNT_BITS - 4) {1'b0}}, crd_set_count};
  wire [BUF_CNT_BITS-1:0] crd_set_flits = (crd_set_wide << 3) + crd_set_wide;
  wire [BUF_CNT_BITS-1:0] crd_sh_size_now = BUF_SIZE - crd_set_flits;

  // free space per pool
  always @(*) begin
    crd_alloc_total = crd_alloc_sh_q;
    for (v_1 = 0; v_1 < VCS; v_1 = v_1 + 1) begin
      crd_rsv_free[v_1*LEN_BITS+:LEN_BITS] = crd_rsv_set_q[v_1] ? RSV_FLITS - crd_alloc_rsv_q[v_1] :
          {LEN_BITS{1'b0}};
      crd_alloc_total = crd_alloc_total + {{(BUF_CNT_BITS - LEN_BITS) {1'b0}}, crd_alloc_rsv_q[v_1]};
    end
  end

  assign crd_sh_free = crd_sh_size_q - crd_alloc_sh_q;

  // allocation counts
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_rsv_set_q  <= RSV_ALL;
      crd_sh_size_q  <= BUF_SIZE - VCS[BUF_CNT_BITS-1:0] * MAX_PKT[BUF_CNT_BITS-1:0];
      crd_alloc_sh_q <= {BUF_CNT_BITS{1'b0}};
      for (v_2 = 0; v_2 < VCS; v_2 = v_2 + 1) begin
        crd_alloc_rsv_q[v_2] <= {LEN_BITS{1'b0}};
      end
    end else begin
      if (crd_take_set) begin
        crd_rsv_set_q <= cfg_rsv_vc;
        crd_sh_size_q <= crd_sh_size_now;
      end
      crd_alloc_sh_q <= crd_alloc_sh_q +
          ((ing_alloc_valid && ing_alloc_pool == POOL_SHARED) ?
           {{(BUF_CNT_BITS - LEN_BITS) {1'b0}}, ing_alloc_len} : {BUF_CNT_BITS{1'b0}}) -
          {{(BUF_CNT_BITS - 1) {1'b0}}, lst_ret_valid_q && lst_ret_pool_q == POOL_SHARED};
      for (v_2 = 0; v_2 < VCS; v_2 = v_2 + 1) begin
        crd_alloc_rsv_q[v_2] <= crd_alloc_rsv_q[v_2] +
            ((ing_alloc_valid && ing_alloc_pool == POOL_RESERVED && ing_alloc_vc == v_2[VC_BITS-1:0]) ?
             ing_alloc_len : {LEN_BITS{1'b0}}) -
            {{(LEN_BITS - 1) {1'b0}}, lst_ret_valid_q && lst_ret_pool_q == POOL_RESERVED &&
             lst_ret_vc_q == v_2[VC_BITS-1:0]};
      end
    end
  end

  // pending credits per pool
  reg [CRD_COUNT_BITS-1:0] crd_inc[0:POOLS-1];
  reg [CRD_COUNT_BITS-1:0] crd_advert[0:POOLS-1];
  reg crd_pick_valid;
  reg [POOL_BITS-1:0] crd_pick;
  integer p;
  integer p_1;
  integer k;
  integer idx;

  always @(*) begin
    for (p = 0; p < POOLS; p = p + 1) begin
      if (p == SHARED_INDEX) begin
        crd_inc[p] = {{(CRD_COUNT_BITS - 1) {1'b0}}, lst_ret_valid_q && lst_ret_pool_q == POOL_SHARED} +
            {{(CRD_COUNT_BITS - 1) {1'b0}}, ing_stray_valid && ing_stray_pool == POOL_SHARED};
        crd_advert[p] = {CRD_COUNT_BITS{1'b0}};
        crd_advert[p][BUF_CNT_BITS-1:0] = crd_sh_size_now - crd_alloc_sh_q;
      end else begin
        crd_inc[p] = {{(CRD_COUNT_BITS - 1) {1'b0}}, lst_ret_valid_q &&
                      lst_ret_pool_q == POOL_RESERVED && lst_ret_vc_q == p[VC_BITS-1:0]} +
            {{(CRD_COUNT_BITS - 1) {1'b0}}, ing_stray_valid && ing_stray_pool == POOL_RESERVED &&
             ing_stray_vc == p[VC_BITS-1:0]};
        crd_advert[p] = crd_set_now[p] ?
            {{(CRD_COUNT_BITS - LEN_BITS) {1'b0}}, RSV_FLITS - crd_alloc_rsv_q[p]} :
            {CRD_COUNT_BITS{1'b0}};
      end
    end
  end

  // round robin among pools with credits pending
  always @(*) begin
    crd_pick_valid = 1'b0;
    crd_pick = {POOL_BITS{1'b0}};
    for (k = POOLS - 1; k >= 0; k = k - 1) begin
      idx = {28'd0, crd_ptr_q} + k;
      if (idx >= POOLS) idx = idx - POOLS;
      if (crd_pend_q[idx] != {CRD_COUNT_BITS{1'b0}}) begin
        crd_pick_valid = 1'b1;
        crd_pick = idx[POOL_BITS-1:0];
      end
    end
  end

  wire crd_send = ing_link_s1 && !ing_link_rise && crd_pick_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crd_ptr_q <= {POOL_BITS{1'b0}};
      inp_crd_valid_q <= 1'b0;
      inp_crd_vc_q <= {VC_BITS{1'b0}};
      inp_crd_pool_q <= POOL_RESERVED;
      inp_crd_count_q <= {CRD_COUNT_BITS{1'b0}};
      for (p_1 = 0; p_1 < POOLS; p_1 = p_1 + 1) begin
        crd_pend_q[p_1] <= {CRD_COUNT_BITS{1'b0}};
      end
    end else begin
      inp_crd_valid_q <= crd_send;
      if (crd_send) begin
        inp_crd_vc_q <= (crd_pick == SHARED_INDEX[POOL_BITS-1:0]) ? {VC_BITS{1'b0}} : crd_pick[VC_BITS-1:0];
        inp_crd_pool_q <= (crd_pick == SHARED_INDEX[POOL_BITS-1:0]) ? POOL_SHARED : POOL_RESERVED;
        inp_crd_count_q <= crd_pend_q[crd_pick];
        crd_ptr_q <= (crd_pick == SHARED_INDEX[POOL_BITS-1:0]) ? {POOL_BITS{1'b0}} : crd_pick + 1'b1;
      end
      for (p_1 = 0; p_1 < POOLS; p_1 = p_1 + 1) begin
        if (!ing_link_s1) begin
          crd_pend_q[p_1] <= {CRD_COUNT_BITS{1'b0}};
        end else if (ing_link_rise) begin
          crd_pend_q[p_1] <= crd_advert[p_1] + crd_inc[p_1];
        end else if (crd_send && crd_pick == p_1[POOL_BITS-1:0]) begin
          crd_pend_q[p_1] <= crd_inc[p_1];
        end else begin
          crd_pend_q[p_1] <= crd_pend_q[p_1] + crd_inc[p_1];
        end
      end
    end
  end

  // packets of each VC still in the router
  reg [PKT_CNT_BITS-1:0] crd_pkt_q[0:VCS-1];

  genvar g;
  generate
    for (g = 0; g < VCS; g = g + 1) begin : g_pkt
      assign crd_pkt_zero[g] = (crd_pkt_q[g] == {PKT_CNT_BITS{1'b0}});
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inp_vc_empty_q <= {VCS{1'b1}};
      for (v_3 = 0; v_3 < VCS; v_3 = v_3 + 1) begin
        crd_pkt_q[v_3] <= {PKT_CNT_BITS{1'b0}};
      end
    end else begin
      inp_vc_empty_q <= crd_pkt_zero;
      for (v_3 = 0; v_3 < VCS; v_3 = v_3 + 1) begin
        crd_pkt_q[v_3] <= crd_pkt_q[v_3] +
            {{(PKT_CNT_BITS - 1) {1'b0}}, ing_hdr_accept && ing_alloc_vc == v_3[VC_BITS-1:0]} -
            {{(PKT_CNT_BITS - 1) {1'b0}}, lst_drop_valid_q && lst_drop_vc_q == v_3[VC_BITS-1:0]} -
            {{(PKT_CNT_BITS - DEP_BITS) {1'b0}}, dep_all[v_3*DEP_BITS+:DEP_BITS]};
      end
    end
  end

endmodule
