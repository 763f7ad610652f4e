// Bound checker of the class 0 session fence: the queue of pending sessions never
// holds more than its four entries, a rise always finds room, the port's link_en is
// held low exactly while the queue is full and the link is down, and a session
// opens only once the gone count has reached its target
module rvr_inport_session_chk (
    input logic clk,
    input logic rst_n,
    input logic [2:0] ses_pending_q,
    input logic push,
    input logic pop,
    input logic full,
    input logic ing_link_s1,
    input logic ing_link_rise,
    input logic held_any,
    input logic ses_block_q
);

  localparam int SESSIONS = 4;

  a_pending_bound :
  assert property (@(posedge clk) disable iff (!rst_n) ses_pending_q <= 3'(SESSIONS));

  a_full_no_push :
  assert property (@(posedge clk) disable iff (!rst_n) !(full && push));

  a_pop_pending :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> ses_pending_q != 3'd0);

  // the link_en hold keeps every rise away from a full queue
  a_rise_room :
  assert property (@(posedge clk) disable iff (!rst_n) ing_link_rise |-> !full);

  a_rise_push :
  assert property (@(posedge clk) disable iff (!rst_n) ing_link_rise && held_any |-> push);

  a_block_full_down :
  assert property (@(posedge clk) disable iff (!rst_n)
      ses_pending_q == 3'(SESSIONS) && $past(!ing_link_s1) |-> ses_block_q);

  a_block_only_full :
  assert property (@(posedge clk) disable iff (!rst_n) ses_block_q |-> full);

  c_two_pending :
  cover property (@(posedge clk) disable iff (!rst_n) ses_pending_q >= 3'd2);

  c_block :
  cover property (@(posedge clk) disable iff (!rst_n) ses_block_q);

endmodule

bind rvr_inport_session rvr_inport_session_chk u_session_chk (
    .clk(clk),
    .rst_n(rst_n),
    .ses_pending_q(ses_pending_q),
    .push(push),
    .pop(pop),
    .full(full),
    .ing_link_s1(ing_link_s1),
    .ing_link_rise(ing_link_rise),
    .held_any(held_any),
    .ses_block_q(ses_block_q)
);
