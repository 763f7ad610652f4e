// Random test of rvr_pool and rvr_arb against queue and age models
`timescale 1ns / 1ps

module tb_parts;

  localparam integer DEPTH = 64;
  localparam integer QUEUES = 12;
  localparam integer DATA_BITS = 64;
  localparam integer SIDE_BITS = 9;
  localparam integer QUEUE_BITS = 4;
  localparam integer ARB_N = 12;
  localparam integer ARB_T3 = 16;
  localparam integer CYCLES = 40000;
  localparam integer WATCHDOG = 2000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  integer errors = 0;
  integer seed;

  always #1 clk = ~clk;

  // pool under test
  reg                         wr_valid;
  reg  [      QUEUE_BITS-1:0] wr_queue;
  reg  [       DATA_BITS-1:0] wr_data;
  reg  [       SIDE_BITS-1:0] wr_side;
  wire [          QUEUES-1:0] head_valid;
  wire [QUEUES*SIDE_BITS-1:0] head_side;
  reg                         pop_valid;
  reg  [      QUEUE_BITS-1:0] pop_queue;
  wire                        out_valid;
  wire [       DATA_BITS-1:0] out_data;
  wire [       SIDE_BITS-1:0] out_side;

  rvr_pool #(
      .DEPTH(DEPTH),
      .QUEUES(QUEUES),
      .DATA_BITS(DATA_BITS),
      .SIDE_BITS(SIDE_BITS)
  ) u_pool (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_queue(wr_queue),
      .wr_data(wr_data),
      .wr_side(wr_side),
      .head_valid(head_valid),
      .head_side(head_side),
      .pop_valid(pop_valid),
      .pop_queue(pop_queue),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_side(out_side)
  );

  // arbiter under test
  reg  [ARB_N-1:0] arb_req;
  reg              arb_accept;
  wire [ARB_N-1:0] arb_gnt;
  wire             arb_gnt_any;

  rvr_arb #(
      .N(ARB_N)
  ) u_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(arb_req),
      .accept(arb_accept),
      .gnt(arb_gnt),
      .gnt_any(arb_gnt_any)
  );

  // queue model
  reg [DATA_BITS-1:0] model_data[QUEUES][$];
  reg [SIDE_BITS-1:0] model_side[QUEUES][$];
  reg [DATA_BITS-1:0] expect_data;
  reg [SIDE_BITS-1:0] expect_side;
  reg expect_valid;
  integer stored;
  integer pops;
  integer bypass_pops;

  // arbiter model: others accepted while each request waits
  integer others[ARB_N];
  integer worst_others;
  integer ones;
  reg [ARB_N-1:0] gnt_seen;
  reg accept_seen;

  task automatic drive_pool(input integer load, input integer drain);
    integer q;
    integer tries;
    wr_valid  = 1'b0;
    pop_valid = 1'b0;
    wr_queue  = '0;
    pop_queue = '0;
    wr_data   = {$urandom, $urandom};
    wr_side   = $urandom;
    if (stored < DEPTH && ($urandom % 100) < load) begin
      wr_valid = 1'b1;
      wr_queue = $urandom % QUEUES;
    end
    if (($urandom % 100) < drain) begin
      for (tries = 0; tries < 4; tries++) begin
        q = $urandom % QUEUES;
        if (model_data[q].size() != 0 || (wr_valid && wr_queue == q)) begin
          pop_valid = 1'b1;
          pop_queue = q;
          break;
        end
      end
    end
  endtask

  initial begin
    integer cycle;
    integer q;
    integer i;
    integer idle;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    wr_valid = 0;
    pop_valid = 0;
    wr_queue = 0;
    pop_queue = 0;
    wr_data = 0;
    wr_side = 0;
    arb_req = 0;
    arb_accept = 0;
    stored = 0;
    pops = 0;
    bypass_pops = 0;
    expect_valid = 0;
    worst_others = 0;
    idle = 0;
    for (i = 0; i < ARB_N; i++) others[i] = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      // pool stimulus in phases: fill, drain, mixed
      case ((cycle / 2000) % 3)
        0: drive_pool(90, 30);
        1: drive_pool(20, 90);
        default: drive_pool(50, 55);
      endcase

      // arbiter stimulus: sticky requests, every other phase saturated
      for (i = 0; i < ARB_N; i++) begin
        if (!arb_req[i] && ($urandom % 100) < (((cycle / 1000) % 2 == 1) ? 100 : 30))
          arb_req[i] = 1'b1;
      end
      arb_accept = ($urandom % 100) < 85;
      #0.1;
      // head view against the model
      for (q = 0; q < QUEUES; q++) begin
        if (model_data[q].size() != 0) begin
          if (!head_valid[q] || head_side[q*SIDE_BITS+:SIDE_BITS] !== model_side[q][0]) begin
            $display("ERROR pool head q%0d cycle %0d", q, cycle);
            errors++;
          end
        end else if (head_valid[q] !== (wr_valid && wr_queue == q)) begin
          $display("ERROR pool empty head q%0d cycle %0d", q, cycle);
          errors++;
        end
      end

      ones = $countones(arb_gnt);
      if ((arb_req != 0 && ones != 1) || (arb_req == 0 && ones != 0) || (arb_gnt & ~arb_req) != 0) begin
        $display("ERROR arb grant %b for req %b", arb_gnt, arb_req);
        errors++;
      end

      gnt_seen = arb_gnt;
      accept_seen = arb_accept;
      @(posedge clk);
      #0.1;

      // model update after the edge
      if (pop_valid && model_data[pop_queue].size() == 0) begin
        bypass_pops++;
        expect_data = wr_data;
        expect_side = wr_side;
      end else begin
        if (pop_valid) begin
          expect_data = model_data[pop_queue].pop_front();
          expect_side = model_side[pop_queue].pop_front();
          stored--;
        end
        if (wr_valid) begin
          model_data[wr_queue].push_back(wr_data);
          model_side[wr_queue].push_back(wr_side);
          stored++;
        end
      end
      if (pop_valid) pops++;
      if (pop_valid) begin
        if (!out_valid || out_data !== expect_data || out_side !== expect_side) begin
          $display("ERROR pool out cycle %0d q%0d got %h/%h expected %h/%h", cycle, pop_queue,
                   out_data, out_side, expect_data, expect_side);
          errors++;
        end
      end else if (out_valid) begin
        $display("ERROR pool out_valid without pop");
        errors++;
      end

      // arbiter bound bookkeeping
      if (accept_seen && gnt_seen != 0) begin
        for (i = 0; i < ARB_N; i++) begin
          if (gnt_seen[i]) begin
            others[i]  = 0;
            arb_req[i] = 1'b0;
          end else if (arb_req[i]) begin
            others[i]++;
            if (others[i] > worst_others) worst_others = others[i];
          end
        end
      end
      if (pops == 0) idle++;
      if (idle > WATCHDOG) begin
        $display("ERROR watchdog");
        $finish;
      end
    end

    $display("tb_parts: %0d pops (%0d bypassed), arbiter worst wait %0d grants, bound %0d", pops,
             bypass_pops, worst_others, ARB_T3 + ARB_N - 1);
    if (worst_others > ARB_T3 + ARB_N - 1) begin
      $display("ERROR arbiter starvation bound exceeded");
      errors++;
    end
    if (errors == 0) $display("PASS tb_parts");
    else $display("FAIL tb_parts: %0d errors", errors);
    $finish;
  end

endmodule
