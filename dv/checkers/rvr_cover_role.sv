// Test plan cover point of the role change that the reconfiguration controller runs
module rvr_cover_role (
    input wire clk,
    input wire rst_n,
    input wire role_done
);

  c_role_op_done: cover property (@(posedge clk) disable iff (!rst_n) role_done);

endmodule
