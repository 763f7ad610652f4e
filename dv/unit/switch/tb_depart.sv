// Departure network test: notice counts per input VC against a counting model
`timescale 1ns / 1ps

module tb_depart;

  parameter integer RADIX = 16;

  `include "rvr_defs.vh"

  localparam integer PORT_BITS = $clog2(RADIX);
  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer COUNTERS = RADIX * VCS;
  localparam integer LATENCY = 2;
  localparam integer CYCLES = 3000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  always #1 clk = ~clk;

  reg  [            RADIX-1:0] dep_valid;
  reg  [  RADIX*PORT_BITS-1:0] dep_inport;
  reg  [    RADIX*VC_BITS-1:0] dep_invc;
  reg  [            RADIX-1:0] dep_class0;
  wire [COUNTERS*DEP_BITS-1:0] dep_all_q;
  wire [COUNTERS*DEP_BITS-1:0] dep_c0_q;

  rvr_depart #(
      .RADIX(RADIX)
  ) u_depart (
      .clk(clk),
      .rst_n(rst_n),
      .out_dep_valid_q(dep_valid),
      .out_dep_inport_q(dep_inport),
      .out_dep_invc_q(dep_invc),
      .out_dep_class0_q(dep_class0),
      .dep_all_q(dep_all_q),
      .dep_c0_q(dep_c0_q)
  );

  integer errors = 0;
  integer seed;
  integer notices = 0;
  integer widest = 0;

  // expected counts, a ring of the cycles in flight
  int expect_all[LATENCY][COUNTERS];
  int expect_c0[LATENCY][COUNTERS];
  int slot = 0;
  int in_flight = 0;

  // notices for one cycle: mode 0 random, 1 every output to one input VC
  task automatic drive(int mode, int percent);
    int all[COUNTERS];
    int c0[COUNTERS];
    int p0 = $urandom % RADIX;
    int v0 = $urandom % VCS;
    for (int k = 0; k < COUNTERS; k++) begin
      all[k] = 0;
      c0[k]  = 0;
    end
    for (int o = 0; o < RADIX; o++) begin
      int p = (mode == 1) ? p0 : $urandom % RADIX;
      int v = (mode == 1) ? v0 : $urandom % VCS;
      bit valid = (mode == 1) || (($urandom % 100) < percent);
      bit class0 = $urandom % 2;
      dep_valid[o] = valid;
      dep_inport[o*PORT_BITS+:PORT_BITS] = PORT_BITS'(p);
      dep_invc[o*VC_BITS+:VC_BITS] = VC_BITS'(v);
      dep_class0[o] = class0;
      if (valid) begin
        all[p*VCS+v]++;
        if (class0) c0[p*VCS+v]++;
        notices++;
      end
    end
    for (int k = 0; k < COUNTERS; k++) begin
      if (all[k] > widest) widest = all[k];
      expect_all[slot][k] = all[k];
      expect_c0[slot][k]  = c0[k];
    end
    slot = (slot + 1) % LATENCY;
    in_flight++;
  endtask

  task automatic check();
    in_flight--;
    for (int k = 0; k < COUNTERS; k++) begin
      int all = expect_all[slot][k];
      int c0 = expect_c0[slot][k];
      if (dep_all_q[k*DEP_BITS+:DEP_BITS] != all || dep_c0_q[k*DEP_BITS+:DEP_BITS] != c0) begin
        $display("ERROR input %0d VC %0d: counted %0d/%0d expected %0d/%0d", k / VCS, k % VCS,
                 dep_all_q[k*DEP_BITS+:DEP_BITS], dep_c0_q[k*DEP_BITS+:DEP_BITS], all, c0);
        errors++;
      end
    end
  endtask

  task automatic run(int cycles, int mode_every, int percent);
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (in_flight == LATENCY) check();
      drive((mode_every != 0 && n % mode_every == 0) ? 1 : 0, percent);
    end
  endtask

  task automatic reset_pulse();
    @(negedge clk);
    rst_n = 1'b0;
    dep_valid = '0;
    in_flight = 0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    dep_valid  = '0;
    dep_inport = '0;
    dep_invc   = '0;
    dep_class0 = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // random notices, a full pile-up on one input VC every 7th cycle
    run(CYCLES, 7, 60);

    // reset in mid-traffic, notices from the first cycle after it
    reset_pulse();
    run(CYCLES / 2, 5, 90);

    // every output on one input VC, back to back
    run(50, 1, 0);
    run(LATENCY + 1, 0, 0);

    $display("tb_depart RADIX=%0d: %0d notices, up to %0d on one input VC in a cycle", RADIX,
             notices, widest);
    if (widest != RADIX) begin
      $display("ERROR the pile-up case did not run");
      errors++;
    end
    if (errors == 0) $display("PASS tb_depart RADIX=%0d seed=%0d", RADIX, seed);
    else $display("FAIL tb_depart RADIX=%0d seed=%0d: %0d errors", RADIX, seed, errors);
    $finish;
  end

endmodule
