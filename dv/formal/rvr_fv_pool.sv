// Pool proof harness: the pool against a shift-register FIFO per queue
module rvr_fv_pool #(
    parameter integer DEPTH = 4,
    parameter integer QUEUES = 2,
    parameter integer DATA_BITS = 2,
    parameter integer SIDE_BITS = 2
) (
    input wire                      clk,
    input wire                      wr_valid,
    input wire [$clog2(QUEUES)-1:0] wr_queue,
    input wire [     DATA_BITS-1:0] wr_data,
    input wire [     SIDE_BITS-1:0] wr_side,
    input wire                      pop_valid,
    input wire [$clog2(QUEUES)-1:0] pop_queue
);

  localparam integer ENTRY_BITS = DATA_BITS + SIDE_BITS;
  localparam integer COUNT_BITS = $clog2(DEPTH + 1);

  // reset for the first cycle only
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [          QUEUES-1:0] head_valid;
  wire [QUEUES*SIDE_BITS-1:0] head_side;
  wire [          QUEUES-1:0] second_valid;
  wire [QUEUES*SIDE_BITS-1:0] second_side;
  wire                        out_valid;
  wire [       DATA_BITS-1:0] out_data;
  wire [       SIDE_BITS-1:0] out_side;

  rvr_pool #(
      .DEPTH(DEPTH),
      .QUEUES(QUEUES),
      .DATA_BITS(DATA_BITS),
      .SIDE_BITS(SIDE_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .wr_valid(wr_valid),
      .wr_queue(wr_queue),
      .wr_data(wr_data),
      .wr_side(wr_side),
      .head_valid(head_valid),
      .head_side(head_side),
      .second_valid(second_valid),
      .second_side(second_side),
      .pop_valid(pop_valid),
      .pop_queue(pop_queue),
      .out_valid(out_valid),
      .out_data(out_data),
      .out_side(out_side)
  );

  // reference FIFOs, entry 0 at the front
  reg [ENTRY_BITS-1:0] model_q      [QUEUES][DEPTH];
  reg [COUNT_BITS-1:0] model_count_q[QUEUES];
  reg [COUNT_BITS-1:0] stored_q;
  reg [ENTRY_BITS-1:0] expect_q;
  reg                  expect_valid_q;

  wire model_empty = (model_count_q[wr_queue] == 0);
  wire bypass = wr_valid && pop_valid && (wr_queue == pop_queue) && model_empty;
  wire push = wr_valid && !bypass;
  wire pull = pop_valid && !bypass;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) model_count_q[q] <= 0;
      stored_q <= 0;
      expect_valid_q <= 1'b0;
    end else begin
      expect_valid_q <= pop_valid;
      if (bypass) expect_q <= {wr_data, wr_side};
      if (pull) expect_q <= model_q[pop_queue][0];

      for (int q = 0; q < QUEUES; q++) begin
        if (pull && pop_queue == q) begin
          for (int i = 0; i < DEPTH - 1; i++) model_q[q][i] <= model_q[q][i+1];
        end
        if (push && wr_queue == q) begin
          if (pull && pop_queue == q) model_q[q][model_count_q[q]-1] <= {wr_data, wr_side};
          else model_q[q][model_count_q[q]] <= {wr_data, wr_side};
        end
        model_count_q[q] <= model_count_q[q] + (push && wr_queue == q) - (pull && pop_queue == q);
      end
      stored_q <= stored_q + push - pull;
    end
  end

  // the user's side of the interface: credits bound the pool, pops name a head
  always @* begin
    if (rst_n) begin
      assume (!push || stored_q < DEPTH);
      assume (!pop_valid || head_valid[pop_queue]);
    end
  end

  // output in FIFO order, each entry once
  always @* begin
    if (rst_n) begin
      assert (out_valid == expect_valid_q);
      assert (!out_valid || {out_data, out_side} == expect_q);
    end
  end

  // head and second views match the reference
  for (genvar g = 0; g < QUEUES; g++) begin : g_queue
    wire write_hit = wr_valid && wr_queue == g;
    wire [COUNT_BITS-1:0] count = model_count_q[g];

    always @* begin
      if (rst_n) begin
        assert (head_valid[g] == (count != 0 || write_hit));
        assert (count == 0 || head_side[g*SIDE_BITS+:SIDE_BITS] == model_q[g][0][SIDE_BITS-1:0]);
        assert (second_valid[g] == (count > 1 || (count == 1 && write_hit)));
        assert (count < 2 || second_side[g*SIDE_BITS+:SIDE_BITS] == model_q[g][1][SIDE_BITS-1:0]);
      end
    end
  end

  // reachability
  always @* begin
    if (rst_n) begin
      cover (stored_q == DEPTH);
      cover (model_count_q[0] == DEPTH);
      cover (bypass);
      cover (out_valid && push && pull);
    end
  end

endmodule
