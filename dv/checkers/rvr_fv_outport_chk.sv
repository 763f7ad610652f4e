// Proved output port properties, restated for simulation
module rvr_fv_outport_chk #(
    parameter integer VCS = 12,
    parameter integer VC_BITS = 4,
    parameter integer LEN_BITS = 4,
    parameter integer CRD_COUNT_BITS = 10,
    parameter integer TILE_DIM = 8,
    parameter integer QUEUES = 12
) (
    input wire clk,
    input wire rst_n,

    // credit channel and link state (pins)
    input wire rvr_link_up,
    input wire rvr_out_crd_valid,
    input wire [VC_BITS-1:0] rvr_out_crd_vc,
    input wire rvr_out_crd_pool,
    input wire [CRD_COUNT_BITS-1:0] rvr_out_crd_count,
    input wire [CRD_COUNT_BITS-1:0] ds_shared,
    input wire [VCS-1:0] ds_rsv,

    // pending grant and its take, and tail picks
    input wire [VCS-1:0] pending_vc,
    input wire [VCS-1:0] take_rsv_vc,
    input wire take_shr,
    input wire [LEN_BITS-1:0] take_len,
    input wire link_up_q,
    input wire [VCS-1:0] pick_gnt,
    input wire [VCS-1:0] vc_last,

    // counters
    input wire [VCS*CRD_COUNT_BITS-1:0] rsv_crd_q,
    input wire [CRD_COUNT_BITS-1:0] shr_crd_q,

    // column pool pops
    input wire [TILE_DIM*QUEUES-1:0] head_valid,
    input wire [TILE_DIM-1:0] pop_valid,
    input wire [TILE_DIM*4-1:0] pop_ql,

    // transmit flit channel
    input wire flit_valid,
    input wire [VC_BITS-1:0] flit_vc,
    input wire flit_head,
    input wire flit_tail
);

  localparam integer POOLS = VCS + 1;
  localparam integer SHARED_INDEX = VCS;

  // VC exclusivity: packets written to a VC in their write cycle and not yet finished,
  // counted with the pending one
  int vc_pkts[VCS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int v = 0; v < VCS; v++) vc_pkts[v] <= 0;
    end else begin
      for (int v = 0; v < VCS; v++) begin
        vc_pkts[v] <= vc_pkts[v] + (pending_vc[v] ? 1 : 0) - ((pick_gnt[v] && vc_last[v]) ? 1 : 0);
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < VCS; g++) begin : g_vc
      a_fv_vc_exclusive :
      assert property (@(posedge clk) disable iff (!rst_n) vc_pkts[g] + (pending_vc[g] ? 1 : 0) <= 1);
    end
  endgenerate

  // Credit ghost: received while the link is up, minus taken, cleared after a link fall,
  // one cycle behind the pins like the unit's input register. A take is known in the
  // write cycle of its grant, so the ghost keeps the credits of the cycle before with
  // the message of that cycle, and this cycle's value is that less the pending take. A
  // message that takes a pool above its limit after the take of its own cycle leaves
  // the pool at the limit. A link that is up as reset ends counts as down until the
  // pin has been low once.
  logic down_seen;
  logic link_d1;
  logic link_d2;
  logic crd_d1_valid;
  logic [VC_BITS-1:0] crd_d1_vc;
  logic crd_d1_pool;
  logic [CRD_COUNT_BITS-1:0] crd_d1_count;

  function automatic logic pool_hit(input int p, input logic pool, input logic [VC_BITS-1:0] vc);
    return (p == SHARED_INDEX) ? pool == 1'b1 : (pool == 1'b0 && vc == p);
  endfunction

  int base[POOLS];
  bit added[POOLS];
  int ghost[POOLS];

  always_comb begin
    for (int p = 0; p < POOLS; p++) begin
      int limit;
      bit take;
      limit = (p == SHARED_INDEX) ? int'(ds_shared) : (ds_rsv[p] ? 9 : 0);
      take = (p == SHARED_INDEX) ? take_shr : take_rsv_vc[p];
      ghost[p] = base[p] - (take ? int'(take_len) : 0);
      if (added[p] && ghost[p] > limit) ghost[p] = limit;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      down_seen <= 1'b0;
      link_d1 <= 1'b0;
      link_d2 <= 1'b0;
      crd_d1_valid <= 1'b0;
      crd_d1_vc <= '0;
      crd_d1_pool <= 1'b0;
      crd_d1_count <= '0;
      for (int p = 0; p < POOLS; p++) begin
        base[p]  <= 0;
        added[p] <= 1'b0;
      end
    end else begin
      down_seen <= down_seen || !rvr_link_up;
      link_d1 <= rvr_link_up && down_seen;
      link_d2 <= link_d1;
      crd_d1_valid <= rvr_out_crd_valid && rvr_link_up && down_seen;
      crd_d1_vc <= rvr_out_crd_vc;
      crd_d1_pool <= rvr_out_crd_pool;
      crd_d1_count <= rvr_out_crd_count;
      for (int p = 0; p < POOLS; p++) begin
        bit add;
        add = crd_d1_valid && pool_hit(p, crd_d1_pool, crd_d1_vc);
        base[p]  <= link_d1 ? ghost[p] + (add ? int'(crd_d1_count) : 0) : 0;
        added[p] <= link_d1 && add;
      end
    end
  end

  generate
    for (g = 0; g < POOLS; g++) begin : g_pool
      wire [CRD_COUNT_BITS-1:0] unit_crd;

      if (g == SHARED_INDEX) begin : g_shared
        assign unit_crd = shr_crd_q;
      end else begin : g_reserved
        assign unit_crd = rsv_crd_q[g*CRD_COUNT_BITS+:CRD_COUNT_BITS];
      end

      a_fv_crd_positive :
      assert property (@(posedge clk) disable iff (!rst_n) ghost[g] >= 0);
      a_fv_crd_equal :
      assert property (@(posedge clk) disable iff (!rst_n) int'(unit_crd) == ghost[g]);
      a_fv_crd_zero_down :
      assert property (@(posedge clk) disable iff (!rst_n) !link_d2 |-> unit_crd == '0);
    end
  endgenerate

  a_fv_take_link_up :
  assert property (@(posedge clk) disable iff (!rst_n) (|take_rsv_vc) || take_shr |-> link_d2);

  // pops only from queues that hold a flit
  generate
    for (g = 0; g < TILE_DIM; g++) begin : g_row
      a_fv_pop_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          pop_valid[g] |-> head_valid[g*QUEUES+pop_ql[g*4+:4]]);
    end
  endgenerate

  // whole packets on every VC at the link, as the next router sees them
  logic [VCS-1:0] link_open;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_open <= '0;
    end else if (!rvr_link_up) begin
      link_open <= '0;
    end else if (flit_valid) begin
      link_open[flit_vc] <= !flit_tail;
    end
  end

  a_fv_link_vc :
  assert property (@(posedge clk) disable iff (!rst_n) rvr_link_up && flit_valid |-> flit_vc < VCS);
  a_fv_link_whole :
  assert property (@(posedge clk) disable iff (!rst_n)
      rvr_link_up && flit_valid |-> flit_head == !link_open[flit_vc]);

endmodule

bind rvr_outport rvr_fv_outport_chk #(
    .VCS(VCS),
    .VC_BITS(VC_BITS),
    .LEN_BITS(LEN_BITS),
    .CRD_COUNT_BITS(CRD_COUNT_BITS),
    .TILE_DIM(TILE_DIM),
    .QUEUES(QUEUES)
) u_rvr_fv_outport_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rvr_link_up(rvr_link_up),
    .rvr_out_crd_valid(rvr_out_crd_valid),
    .rvr_out_crd_vc(rvr_out_crd_vc),
    .rvr_out_crd_pool(rvr_out_crd_pool),
    .rvr_out_crd_count(rvr_out_crd_count),
    .ds_shared(cfg_ds_shared),
    .ds_rsv(cfg_ds_rsv),
    .pending_vc(u_vcstate.pending_vc),
    .take_rsv_vc(out_take_rsv_vc),
    .take_shr(out_take_shr),
    .take_len(out_take_len),
    .link_up_q(out_link_up_q),
    .pick_gnt(out_pick_gnt),
    .vc_last(u_vcstate.out_vc_last),
    .rsv_crd_q(out_rsv_crd),
    .shr_crd_q(out_shr_crd),
    .head_valid(out_head_valid),
    .pop_valid(out_pop_valid),
    .pop_ql(out_pop_ql),
    .flit_valid(rvr_out_flit_valid),
    .flit_vc(rvr_out_flit_vc),
    .flit_head(rvr_out_flit_head),
    .flit_tail(rvr_out_flit_tail)
);
