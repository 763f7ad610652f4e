// Cycle trace of one unit's pins for the reset check run unit by unit
`timescale 1ns / 1ps
module rvr_gates_trace #(
    parameter integer RECORD_BITS = 1,
    parameter integer REPLAY_BITS = 1,
    parameter integer CYCLES = 80,
    parameter integer UNIT = -1,
    parameter RECORD_KIND = "in",
    parameter REPLAY_KIND = "out"
) (
    clk,
    record,
    replay
);

  input wire clk;
  input wire [RECORD_BITS-1:0] record;
  output reg [REPLAY_BITS-1:0] replay;

  localparam integer SAMPLES = 2 * CYCLES;

  reg [REPLAY_BITS-1:0] trace[0:SAMPLES-1];
  string record_dir;
  string replay_dir;
  string record_name;
  string replay_name;
  integer unit;
  integer sample;
  integer file;
  integer probe;

  // Every cycle has two samples. The first is replayed 0.2 ns after the rising edge
  // and recorded at 0.4 ns, before the testbench moves its inputs (0.5 ns), and the
  // second is replayed at 0.6 ns and recorded at 1 ns. Round 0 has no trace to
  // replay, so every replayed pin stays X.
  initial begin
    unit = UNIT;
    if (unit < 0 && !$value$plusargs("unit=%d", unit)) $fatal(1, "rvr_gates_trace: no +unit");
    if (!$value$plusargs("record_dir=%s", record_dir)) $fatal(1, "rvr_gates_trace: no +record_dir");
    record_name = $sformatf("%s/u%0d.%s", record_dir, unit, RECORD_KIND);
    for (sample = 0; sample < SAMPLES; sample = sample + 1) trace[sample] = {REPLAY_BITS{1'bx}};
    if ($value$plusargs("replay_dir=%s", replay_dir)) begin
      replay_name = $sformatf("%s/u%0d.%s", replay_dir, unit, REPLAY_KIND);
      probe = $fopen(replay_name, "r");
      if (probe == 0) $fatal(1, "rvr_gates_trace: no trace %0s", replay_name);
      $fclose(probe);
      $readmemb(replay_name, trace);
    end
    file = $fopen(record_name, "w");
    if (file == 0) $fatal(1, "rvr_gates_trace: cannot write %0s", record_name);

    sample = 0;
    replay = trace[0];
    #0.4 $fdisplay(file, "%b", record);
    #0.2 replay = trace[1];
    #0.4 $fdisplay(file, "%b", record);
    $fflush(file);
    forever begin
      @(posedge clk);
      sample = sample + 2;
      #0.2 replay = sample < SAMPLES ? trace[sample] : {REPLAY_BITS{1'bx}};
      #0.2 $fdisplay(file, "%b", record);
      #0.2 replay = sample + 1 < SAMPLES ? trace[sample+1] : {REPLAY_BITS{1'bx}};
      #0.4 $fdisplay(file, "%b", record);
      $fflush(file);
    end
  end

endmodule
