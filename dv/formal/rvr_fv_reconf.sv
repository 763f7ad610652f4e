// Property wrapper for rvr_reconf: the hold of an output, with the cycle the output
// adds, never lasts more than the quiesce bound, whatever the register writes and the
// output's queue activity
module rvr_fv_reconf #(
    parameter integer RADIX = 4
) (
    clk,
    rst_n,
    cfg_bus_wr_valid,
    cfg_bus_wr_addr,
    cfg_bus_wr_data,
    cfg_bus_wr_strb,
    cfg_bus_rd_addr,
    cfg_quiesce_q,
    cfg_vc_map_q,
    out_ql_active,
    out_rsv_seen_q,
    out_fence_q,
    out_fence_vc_q,
    out_idle_q,
    inp_row_valid_s6,
    inp_row_head_s6,
    inp_row_epoch_s6
);

  localparam integer PORT_BITS = $clog2(RADIX);
  localparam integer HELD_BITS = 10;
  localparam [HELD_BITS-1:0] QUIESCE_MAX = 10'd256;

  input wire clk;
  input wire rst_n;
  input wire cfg_bus_wr_valid;
  input wire [15:2] cfg_bus_wr_addr;
  input wire [31:0] cfg_bus_wr_data;
  input wire [3:0] cfg_bus_wr_strb;
  input wire [15:2] cfg_bus_rd_addr;
  input wire [8:0] cfg_quiesce_q;
  input wire [RADIX*48-1:0] cfg_vc_map_q;
  input wire [RADIX*12-1:0] out_ql_active;
  input wire [RADIX*12-1:0] out_rsv_seen_q;
  input wire [RADIX*3-1:0] out_fence_q;
  input wire [RADIX*12-1:0] out_fence_vc_q;
  input wire [RADIX-1:0] out_idle_q;
  input wire [RADIX-1:0] inp_row_valid_s6;
  input wire [RADIX-1:0] inp_row_head_s6;
  input wire [RADIX-1:0] inp_row_epoch_s6;

  wire [RADIX-1:0] rcf_hold_q;

  rvr_reconf #(
      .RADIX(RADIX)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .rcf_wr_hit(),
      .rcf_wr_resp(),
      .rcf_rd_hit(),
      .rcf_rd_data(),
      .cfg_quiesce_q(cfg_quiesce_q),
      .cfg_vc_map_q(cfg_vc_map_q),
      .out_ql_active(out_ql_active),
      .out_rsv_seen_q(out_rsv_seen_q),
      .out_fence_q(out_fence_q),
      .out_fence_vc_q(out_fence_vc_q),
      .out_idle_q(out_idle_q),
      .inp_row_valid_s6(inp_row_valid_s6),
      .inp_row_head_s6(inp_row_head_s6),
      .inp_row_epoch_s6(inp_row_epoch_s6),
      .rcf_busy_q(),
      .rcf_hold_q(rcf_hold_q),
      .rcf_entry_q(),
      .rcf_fence_set_q(),
      .rcf_fence_vc_q(),
      .rcf_map_wr_valid_q(),
      .rcf_map_wr_port_q(),
      .rcf_map_wr_vc_q(),
      .rcf_irq_abort_q(),
      .rcf_irq_done_q()
  );

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // Consecutive held cycles before this one, and the largest clamped bound in force in
  // them. The output registers the hold once, so its held time is one cycle longer than
  // the controller's.
  localparam [8:0] BOUND_MIN = 9'd4;
  localparam [8:0] BOUND_MAX = 9'd256;
  wire [8:0] bound_now = (cfg_quiesce_q > BOUND_MAX) ? BOUND_MAX :
      (cfg_quiesce_q < BOUND_MIN) ? BOUND_MIN : cfg_quiesce_q;
  reg [HELD_BITS-1:0] held_q;
  reg [8:0] bound_seen_q;
  wire [8:0] bound_held = (bound_now > bound_seen_q) ? bound_now : bound_seen_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= {HELD_BITS{1'b0}};
      bound_seen_q <= 9'd0;
    end else if (|rcf_hold_q) begin
      held_q <= held_q + 1'b1;
      bound_seen_q <= bound_held;
    end else begin
      held_q <= {HELD_BITS{1'b0}};
      bound_seen_q <= 9'd0;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assert (held_q <= QUIESCE_MAX);
      assert ((rcf_hold_q & (rcf_hold_q - 1'b1)) == {RADIX{1'b0}});
      if (|rcf_hold_q) assert (held_q + 10'd2 <= {1'b0, bound_held});
    end
  end

  // helper invariants for the induction: the ghost count follows the wait counter
  localparam [1:0] ST_HOLD = 2'd1;
  localparam [1:0] ST_QUIESCE = 2'd2;
  wire [1:0] state = dut.rcf_state_q;
  wire [8:0] wait_count = dut.rcf_wait_q;

  always @(*) begin
    if (rst_n) begin
      assert ((|rcf_hold_q) == ((state == ST_HOLD) || (state == ST_QUIESCE)));
      if (state == ST_HOLD) assert (held_q == {HELD_BITS{1'b0}});
      if (state == ST_HOLD) assert (bound_seen_q == 9'd0);
      if (dut.rcf_swapped_q) assert (state == ST_QUIESCE);
      if (state == ST_QUIESCE) begin
        assert (wait_count >= 9'd2 && wait_count <= 9'd255);
        assert (held_q == {1'b0, wait_count} - 1'b1 + {9'd0, dut.rcf_swapped_q});
        if (!dut.rcf_swapped_q) assert (wait_count < bound_seen_q);
        if (dut.rcf_swapped_q) assert (wait_count + 9'd2 <= bound_seen_q);
      end
    end
  end

  // a long hold, an abort and a finished walk are reachable
  always @(*) begin
    if (rst_n) begin
      cover (held_q == 10'd20);
      cover (dut.rcf_irq_abort_q);
      cover (dut.rcf_irq_done_q);
    end
  end

endmodule
