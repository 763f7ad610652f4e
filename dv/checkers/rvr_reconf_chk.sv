// Bound checker of the reconfiguration controller: quiesce bound, held time at the
// output, one held output, swap inside a hold, and a gap between the holds of one walk
module rvr_reconf_chk #(
    parameter int RADIX = 64
) (
    input logic clk,
    input logic rst_n,
    input logic [8:0] cfg_quiesce_q,
    input logic rcf_busy_q,
    input logic [RADIX-1:0] rcf_hold_q,
    input logic [RADIX-1:0] rcf_fence_set_q,
    input logic rcf_map_wr_valid_q,
    input logic [$clog2(RADIX)-1:0] rcf_map_wr_port_q,
    input logic rcf_irq_abort_q,
    input logic rcf_irq_done_q,
    input logic rcf_role_busy_q,
    input logic [RADIX-1:0] rcf_role_pend_q,
    input logic rcf_role_wr_valid_q,
    input logic [$clog2(RADIX)-1:0] rcf_role_wr_port_q,
    input logic [RADIX-1:0] cnt_port_busy_q,
    input logic rcf_irq_role_done_q,
    input logic rcf_irq_role_abort_q
);

  localparam int QUIESCE_MAX = 256;
  localparam int GAP = 16;

  wire holding = |rcf_hold_q;

  // consecutive held cycles before this one, and free cycles since the last hold
  int unsigned held_count;
  int unsigned free_count;
  logic [RADIX-1:0] last_hold;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_count <= 0;
      free_count <= GAP;
      last_hold  <= '0;
    end else begin
      held_count <= holding ? held_count + 1 : 0;
      free_count <= holding ? 0 : free_count + 1;
      if (holding) last_hold <= rcf_hold_q;
    end
  end

  // the hold of one output never lasts more than the largest bound
  a_quiesce_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held_count <= QUIESCE_MAX);

  // The output registers the hold once, so it holds the level for one cycle more than
  // the controller does. That time must fit in the largest clamped bound in force
  // during the hold, because a bound written lower ends the hold at once.
  localparam int QUIESCE_MIN = 4;
  int unsigned bound_now;
  int unsigned bound_seen;

  always_comb begin
    bound_now = (cfg_quiesce_q > QUIESCE_MAX) ? QUIESCE_MAX :
        (cfg_quiesce_q < QUIESCE_MIN) ? QUIESCE_MIN : int'(cfg_quiesce_q);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) bound_seen <= 0;
    else if (!holding) bound_seen <= 0;
    else if (bound_now > bound_seen) bound_seen <= bound_now;
  end

  wire [31:0] bound_held = (bound_now > bound_seen) ? bound_now : bound_seen;

  a_output_held_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      holding |-> held_count + 2 <= bound_held)
  else $error("output held for %0d cycles so far against a bound of %0d", held_count + 2, bound_held);

  a_hold_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rcf_hold_q));

  a_hold_needs_busy :
  assert property (@(posedge clk) disable iff (!rst_n) holding |-> rcf_busy_q);

  // the hold of the swapped port stays up while its map is written and ends after it
  a_hold_through_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcf_map_wr_valid_q |-> rcf_hold_q == (RADIX'(1) << rcf_map_wr_port_q));

  a_release_after_swap :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rcf_map_wr_valid_q) |-> !holding);

  a_fence_with_swap :
  assert property (@(posedge clk) disable iff (!rst_n)
      (|rcf_fence_set_q) |-> rcf_map_wr_valid_q && $onehot(rcf_fence_set_q) &&
      rcf_fence_set_q[rcf_map_wr_port_q]);

  // between two ports of one walk every output is free for the gap
  a_walk_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      holding && !$past(holding) && $past(rcf_busy_q) && $past(rcf_busy_q, 2) |->
      free_count >= GAP);

  a_irq_once :
  assert property (@(posedge clk) disable iff (!rst_n) !(rcf_irq_abort_q && rcf_irq_done_q));

  // role change: one port pending at most, and a commit only once its count is zero
  a_role_pend_onehot :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(rcf_role_pend_q) && (!rcf_role_busy_q || (|rcf_role_pend_q)) &&
      (!(|rcf_role_pend_q) || rcf_role_busy_q || rcf_role_wr_valid_q));

  logic [RADIX-1:0] pend_last;
  logic [RADIX-1:0] count_busy_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_last <= '0;
      count_busy_last <= '0;
    end else begin
      pend_last <= rcf_role_pend_q;
      count_busy_last <= cnt_port_busy_q;
    end
  end

  a_role_commit_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      rcf_role_wr_valid_q |-> pend_last[rcf_role_wr_port_q] &&
      !count_busy_last[rcf_role_wr_port_q] && !rcf_role_busy_q);

  a_role_irq_once :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(rcf_irq_role_done_q && rcf_irq_role_abort_q) && (rcf_irq_role_done_q == rcf_role_wr_valid_q));

  c_role_commit :
  cover property (@(posedge clk) disable iff (!rst_n) rcf_role_wr_valid_q);

  c_abort :
  cover property (@(posedge clk) disable iff (!rst_n) rcf_irq_abort_q);

  c_swap :
  cover property (@(posedge clk) disable iff (!rst_n) rcf_map_wr_valid_q && |rcf_fence_set_q);

endmodule

bind rvr_reconf rvr_reconf_chk #(
    .RADIX(RADIX)
) u_rvr_reconf_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_quiesce_q(cfg_quiesce_q),
    .rcf_busy_q(rcf_busy_q),
    .rcf_hold_q(rcf_hold_q),
    .rcf_fence_set_q(rcf_fence_set_q),
    .rcf_map_wr_valid_q(rcf_map_wr_valid_q),
    .rcf_map_wr_port_q(rcf_map_wr_port_q),
    .rcf_irq_abort_q(rcf_irq_abort_q),
    .rcf_irq_done_q(rcf_irq_done_q),
    .rcf_role_busy_q(rcf_role_busy_q),
    .rcf_role_pend_q(rcf_role_pend_q),
    .rcf_role_wr_valid_q(rcf_role_wr_valid_q),
    .rcf_role_wr_port_q(rcf_role_wr_port_q),
    .cnt_port_busy_q(cnt_port_busy_q),
    .rcf_irq_role_done_q(rcf_irq_role_done_q),
    .rcf_irq_role_abort_q(rcf_irq_role_abort_q)
);
