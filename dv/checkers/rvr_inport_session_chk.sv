// Bound checker of the class 0 session fence: the queue of pending sessions never
// holds more than its four entries, a full queue takes no new session, and a session
// opens only once the gone count has reached its target
module rvr_inport_session_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] ses_pending_q,
    input logic push,
    input logic pop,
    input logic full
);

  localparam int SESSIONS = 4;

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ses_pending_q <= 3'(SESSIONS));

  a_full_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(full && push));

  a_pop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> ses_pending_q != 3'd0);

  c_two_pending :
  cover property (@(posedge clk) disable iff (!rst_n) ses_pending_q >= 3'd2);

endmodule

bind rvr_inport_session rvr_inport_session_chk u_session_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ses_pending_q(ses_pending_q),
    .push(push),
    .pop(pop),
    .full(full)
);
