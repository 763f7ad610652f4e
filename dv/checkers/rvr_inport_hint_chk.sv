// Bound checker for the hints stored at a local input
module rvr_inport_hint_chk (
    clk,
    rst_n,
    ing_link_s1,
    cfg_hint_age,
    inp_hint
);

  `include "rvr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire ing_link_s1;
  input wire [HINT_AGE_BITS-1:0] cfg_hint_age;
  input wire [HINT_VEC_BITS-1:0] inp_hint;

  a_hint_cleared_link_down :
  assert property (@(posedge clk) disable iff (!rst_n) !ing_link_s1 |=> inp_hint == '0);

  a_hint_off_at_age_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_hint_age == '0 && $past(cfg_hint_age) == '0 |-> inp_hint == '0);

  a_hint_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(inp_hint));

  c_hint_held :
  cover property (@(posedge clk) disable iff (!rst_n) inp_hint != '0);

endmodule

bind rvr_inport_hint rvr_inport_hint_chk u_rvr_inport_hint_chk (.*);
