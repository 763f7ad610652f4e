// Test plan cover points of the reconfiguration controller: every remap outcome
module rvr_cover_reconf (
    input wire       clk,
    input wire       rst_n,
    input wire       cmd_write,
    input wire [3:0] cmd_code,
    input wire       abort,
    input wire       walk_done
);

  `include "rvr_regs.vh"

  c_remap_done: cover property (@(posedge clk) disable iff (!rst_n) walk_done);
  c_remap_abort: cover property (@(posedge clk) disable iff (!rst_n) abort);
  c_remap_refused_busy: cover property (@(posedge clk) disable iff (!rst_n)
      cmd_write && (cmd_code == RCF_CODE_BUSY));
  c_remap_refused_bad_arg: cover property (@(posedge clk) disable iff (!rst_n)
      cmd_write && (cmd_code == RCF_CODE_BAD_ARG));
  c_remap_refused_level: cover property (@(posedge clk) disable iff (!rst_n)
      cmd_write && (cmd_code == RCF_CODE_LEVEL));
  c_remap_refused_peer: cover property (@(posedge clk) disable iff (!rst_n)
      cmd_write && (cmd_code == RCF_CODE_PEER));
  c_remap_refused_fence: cover property (@(posedge clk) disable iff (!rst_n)
      cmd_write && (cmd_code == RCF_CODE_FENCE));

endmodule
