// One unit of the gate-level router out of reset from an all-X start, on the input
// trace that the top-level run recorded
`timescale 1ns / 1ps
module rvr_gates_unit_tb;
  localparam integer CYCLES = 74;

  reg clk = 1'b0;
  always #1.111 clk = ~clk;

  // counted by the flop models (RVR_GATES_RESET_PINS)
  integer reset_pin_errors = 0;

  rvr_gates_unit u_unit (.clk(clk));

  initial begin
    repeat (CYCLES) @(posedge clk);
    #1.5;
    if (reset_pin_errors == 0) $display("PASS: no X on a reset pin in %0d cycles", CYCLES);
    else $display("FAIL: %0d flop clock edges with an X reset pin", reset_pin_errors);
    $finish;
  end

endmodule
