// Class 0 session fence of the input port. Every rise of the link at which some
// accepted class 0 packet has not yet gone opens a session whose target is the
// accepted count, and class 0 packets accepted while a session is pending carry the
// newest session number and are held until that session has opened. Targets open
// in order, checked against the live gone count in every cycle. While the queue is
// full and the link is down, the block keeps the port's link_en low, so no rise can
// find the queue full.
module rvr_inport_session #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    ing_link_s1,
    ing_link_rise,
    ing_c0_valid,
    dep_c0,
    lst_c0_drop_valid_q,
    ses_mark,
    ses_id,
    ses_opened_q,
    ses_pending_q,
    ses_block_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"
  `include "rvr_inport_desc.vh"

  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer PENDING_BITS = 3;
  localparam [SESSION_BITS-1:0] SESSION_ONE = 1;
  localparam [PENDING_BITS-1:0] PENDING_FULL = SESSIONS[PENDING_BITS-1:0];
  localparam integer QUEUE_BITS = 2;

  input wire clk;
  input wire rst_n;

  // link state and rise, and class 0 headers accepted, all in the ingress stage
  input wire ing_link_s1;
  input wire ing_link_rise;
  input wire ing_c0_valid;

  // class 0 packets gone
  input wire [VCS*DEP_BITS-1:0] dep_c0;
  input wire lst_c0_drop_valid_q;

  // mark of a class 0 header accepted in this cycle
  output wire ses_mark;
  output wire [SESSION_BITS-1:0] ses_id;

  // pending sessions, for the list heads
  output reg [SESSION_BITS-1:0] ses_opened_q;
  output reg [PENDING_BITS-1:0] ses_pending_q;

  // link_en hold of the port
  output reg ses_block_q;

  reg [SESSION_CNT_BITS-1:0] ses_arrived_q;
  reg [SESSION_CNT_BITS-1:0] ses_gone_q;
  reg [SESSION_CNT_BITS-1:0] ses_target_q[0:SESSIONS-1];
  reg [QUEUE_BITS-1:0] ses_head_q;
  reg [SESSION_BITS-1:0] ses_pushed_q;

  // gone this cycle, every VC together
  reg [SESSION_CNT_BITS-1:0] gone_sum;

  always @(*) begin : b_gone_sum
    integer v;

    gone_sum = {{(SESSION_CNT_BITS - 1) {1'b0}}, lst_c0_drop_valid_q};
    for (v = 0; v < VCS; v = v + 1) begin
      gone_sum = gone_sum + {{(SESSION_CNT_BITS - DEP_BITS) {1'b0}}, dep_c0[v*DEP_BITS+:DEP_BITS]};
    end
  end

  // The oldest target opens once the gone count has reached it. The difference is
  // taken every cycle on the live counts, so it never wraps unseen.
  wire [SESSION_CNT_BITS-1:0] oldest_margin = ses_gone_q - ses_target_q[ses_head_q];
  wire pop = (ses_pending_q != {PENDING_BITS{1'b0}}) && !oldest_margin[SESSION_CNT_BITS-1];

  // A rise with a class 0 packet still here opens a session, unless the queue is full.
  wire held_any = (ses_arrived_q != ses_gone_q);
  wire full = (ses_pending_q == PENDING_FULL);
  wire push = ing_link_rise && held_any && !full;
  wire [QUEUE_BITS-1:0] tail_slot = ses_head_q + ses_pending_q[QUEUE_BITS-1:0];
  wire [PENDING_BITS-1:0] pending_next = ses_pending_q + {{(PENDING_BITS - 1) {1'b0}}, push} -
      {{(PENDING_BITS - 1) {1'b0}}, pop};

  assign ses_mark = (pending_next != {PENDING_BITS{1'b0}});
  assign ses_id   = push ? ses_pushed_q + SESSION_ONE : ses_pushed_q;

  always @(posedge clk or negedge rst_n) begin : b_session
    integer k;

    if (!rst_n) begin
      ses_arrived_q <= {SESSION_CNT_BITS{1'b0}};
      ses_gone_q <= {SESSION_CNT_BITS{1'b0}};
      ses_head_q <= {QUEUE_BITS{1'b0}};
      ses_pushed_q <= {SESSION_BITS{1'b0}};
      ses_opened_q <= {SESSION_BITS{1'b0}};
      ses_pending_q <= {PENDING_BITS{1'b0}};
      ses_block_q <= 1'b0;
      for (k = 0; k < SESSIONS; k = k + 1) ses_target_q[k] <= {SESSION_CNT_BITS{1'b0}};
    end else begin
      ses_arrived_q <= ses_arrived_q + {{(SESSION_CNT_BITS - 1) {1'b0}}, ing_c0_valid};
      ses_gone_q <= ses_gone_q + gone_sum;
      ses_pending_q <= pending_next;
      ses_block_q <= (pending_next == PENDING_FULL) && !ing_link_s1;
      if (push) begin
        ses_target_q[tail_slot] <= ses_arrived_q;
        ses_pushed_q <= ses_pushed_q + SESSION_ONE;
      end
      if (pop) begin
        ses_head_q   <= ses_head_q + {{(QUEUE_BITS - 1) {1'b0}}, 1'b1};
        ses_opened_q <= ses_opened_q + SESSION_ONE;
      end
    end
  end


endmodule
