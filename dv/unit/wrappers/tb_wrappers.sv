// RAM wrappers and reset synchronizer against their contracts, in either build
module tb_wrappers;

  localparam integer CYCLES = 20000;
  localparam integer RESET_CYCLES = 4;
  localparam integer SRAM_LANES = 5;
  localparam integer RF_LANES = 5;

  logic clk;
  logic rst;
  logic run;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // lanes, sized like the uses in the design plus small and odd shapes
  int unsigned sram_errors[SRAM_LANES];
  int unsigned sram_checks[SRAM_LANES];
  int unsigned rf_errors[RF_LANES];
  int unsigned rf_checks[RF_LANES];
  int unsigned rf_collisions[RF_LANES];

  sram_lane #(
      .DEPTH(128),
      .WIDTH(512)
  ) u_sram_buffer (
      .clk   (clk),
      .rst   (rst),
      .run   (run),
      .errors(sram_errors[0]),
      .checks(sram_checks[0])
  );

  sram_lane #(
      .DEPTH(32),
      .WIDTH(512)
  ) u_sram_small_buffer (
      .clk   (clk),
      .rst   (rst),
      .run   (run),
      .errors(sram_errors[1]),
      .checks(sram_checks[1])
  );

  sram_lane #(
      .DEPTH(1024),
      .WIDTH(44)
  ) u_sram_group_table (
      .clk   (clk),
      .rst   (rst),
      .run   (run),
      .errors(sram_errors[2]),
      .checks(sram_checks[2])
  );

  sram_lane #(
      .DEPTH(384),
      .WIDTH(24)
  ) u_sram_odd (
      .clk   (clk),
      .rst   (rst),
      .run   (run),
      .errors(sram_errors[3]),
      .checks(sram_checks[3])
  );

  sram_lane #(
      .DEPTH(16),
      .WIDTH(20)
  ) u_sram_flops (
      .clk   (clk),
      .rst   (rst),
      .run   (run),
      .errors(sram_errors[4]),
      .checks(sram_checks[4])
  );

  rf_lane #(
      .DEPTH(64),
      .WIDTH(512)
  ) u_rf_pool (
      .clk       (clk),
      .rst       (rst),
      .run       (run),
      .errors    (rf_errors[0]),
      .checks    (rf_checks[0]),
      .collisions(rf_collisions[0])
  );

  rf_lane #(
      .DEPTH(512),
      .WIDTH(118)
  ) u_rf_descriptors (
      .clk       (clk),
      .rst       (rst),
      .run       (run),
      .errors    (rf_errors[1]),
      .checks    (rf_checks[1]),
      .collisions(rf_collisions[1])
  );

  rf_lane #(
      .DEPTH(32),
      .WIDTH(100)
  ) u_rf_narrow (
      .clk       (clk),
      .rst       (rst),
      .run       (run),
      .errors    (rf_errors[2]),
      .checks    (rf_checks[2]),
      .collisions(rf_collisions[2])
  );

  rf_lane #(
      .DEPTH(128),
      .WIDTH(118)
  ) u_rf_small_descriptors (
      .clk       (clk),
      .rst       (rst),
      .run       (run),
      .errors    (rf_errors[3]),
      .checks    (rf_checks[3]),
      .collisions(rf_collisions[3])
  );

  rf_lane #(
      .DEPTH(16),
      .WIDTH(20)
  ) u_rf_flops (
      .clk       (clk),
      .rst       (rst),
      .run       (run),
      .errors    (rf_errors[4]),
      .checks    (rf_checks[4]),
      .collisions(rf_collisions[4])
  );

  // reset synchronizer
  logic rst_n_in;
  wire  rst_n_out;
  int   sync_errors;

  rvr_reset_sync u_reset_sync (
      .clk      (clk),
      .rst_n_in (rst_n_in),
      .rst_n_out(rst_n_out)
  );

  task automatic expect_reset(input logic value, input string when);
    if (rst_n_out !== value) begin
      sync_errors++;
      $display("reset_sync: rst_n_out %b %s, expected %b", rst_n_out, when, value);
    end
  endtask

  // Assert between edges, then release and count the edges to the output release.
  task automatic check_reset_sync();
    @(posedge clk);
    #2 rst_n_in = 1'b0;
    #1 expect_reset(1'b0, "1 time unit after rst_n_in fell, no edge yet");
    repeat (3) @(posedge clk);
    @(negedge clk) rst_n_in = 1'b1;
    @(posedge clk);
    #1 expect_reset(1'b0, "after the first edge of the release");
    @(posedge clk);
    #1 expect_reset(1'b1, "after the second edge of the release");
    repeat (3) @(posedge clk);
    #1 expect_reset(1'b1, "while rst_n_in stays high");
  endtask

  int unsigned total_errors;
  int unsigned total_checks;

  initial begin
    rst = 1'b1;
    run = 1'b0;
    rst_n_in = 1'b1;
    sync_errors = 0;
    repeat (RESET_CYCLES) @(posedge clk);
    @(negedge clk) begin
      rst = 1'b0;
      run = 1'b1;
    end
    repeat (CYCLES) @(posedge clk);
    @(negedge clk) run = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);

    check_reset_sync();

    // A lane with few checked reads would pass without testing anything.
    total_errors = sync_errors;
    total_checks = 0;
    for (int i = 0; i < SRAM_LANES; i++) begin
      total_errors += sram_errors[i];
      total_checks += sram_checks[i];
      if (sram_checks[i] < CYCLES / 4) begin
        total_errors++;
        $display("sram lane %0d: only %0d checked cycles", i, sram_checks[i]);
      end
    end
    for (int i = 0; i < RF_LANES; i++) begin
      total_errors += rf_errors[i];
      total_checks += rf_checks[i];
      if (rf_checks[i] < CYCLES / 8 || rf_collisions[i] == 0) begin
        total_errors++;
        $display("rf lane %0d: only %0d checked reads, %0d collisions", i, rf_checks[i],
                 rf_collisions[i]);
      end
    end

`ifdef RVR_ASAP7
    $display("tb_wrappers (ASAP7 macro build): %0d checks, %0d errors", total_checks, total_errors);
`else
    $display("tb_wrappers (flop build): %0d checks, %0d errors", total_checks, total_errors);
`endif
    if (total_errors != 0) $fatal(1, "tb_wrappers FAILED");
    $display("tb_wrappers PASSED");
    $finish;
  end

  // cycle watchdog
  initial begin
    repeat (CYCLES + 1000) @(posedge clk);
    $fatal(1, "tb_wrappers: watchdog expired");
  end

endmodule
