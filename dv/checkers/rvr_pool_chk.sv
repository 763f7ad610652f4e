// Bound checker for rvr_pool
module rvr_pool_chk #(
    parameter integer DEPTH = 64,
    parameter integer QUEUES = 12,
    parameter integer DATA_BITS = 512,
    parameter integer SIDE_BITS = 8,
    parameter integer BYPASS = 1,
    parameter integer POP_STAGE = 0
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        wr_valid,
    input wire [  $clog2(QUEUES)-1:0] wr_queue,
    input wire [       DATA_BITS-1:0] wr_data,
    input wire [       SIDE_BITS-1:0] wr_side,
    input wire [          QUEUES-1:0] head_valid,
    input wire [QUEUES*SIDE_BITS-1:0] head_side,
    input wire [          QUEUES-1:0] second_valid,
    input wire [QUEUES*SIDE_BITS-1:0] second_side,
    input wire [          QUEUES-1:0] stored_head_valid,
    input wire [QUEUES*SIDE_BITS-1:0] stored_head_side,
    input wire [          QUEUES-1:0] stored_second_valid,
    input wire [QUEUES*SIDE_BITS-1:0] stored_second_side,
    input wire                        pop_valid,
    input wire [  $clog2(QUEUES)-1:0] pop_queue,
    input wire                        out_valid,
    input wire [       DATA_BITS-1:0] out_data,
    input wire [       SIDE_BITS-1:0] out_side
);

  localparam integer SIGN_BITS = 64;

  // per-queue model of the stored flits, data folded to a signature
  reg [SIGN_BITS+SIDE_BITS-1:0] model[QUEUES][$];
  reg [SIGN_BITS+SIDE_BITS-1:0] expect_q;
  reg expect_valid_q;
  reg held_q;
  integer stored;

  function automatic [SIGN_BITS-1:0] fold(input [DATA_BITS-1:0] data);
    integer k;
    fold = '0;
    for (k = 0; k < DATA_BITS; k++) fold[k%SIGN_BITS] ^= data[k];
  endfunction

  wire bypass = wr_valid && pop_valid && (wr_queue == pop_queue) && (model[wr_queue].size() == 0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) model[q].delete();
      stored <= 0;
      expect_valid_q <= 1'b0;
      held_q <= 1'b0;
    end else begin
      expect_valid_q <= pop_valid;
      held_q <= (POP_STAGE != 0) && pop_valid && !bypass;
      if (bypass) begin
        expect_q <= {fold(wr_data), wr_side};
      end else begin
        if (pop_valid && model[pop_queue].size() != 0) expect_q <= model[pop_queue].pop_front();
        if (wr_valid) model[wr_queue].push_back({fold(wr_data), wr_side});
        stored <= stored + (wr_valid ? 1 : 0) - (pop_valid ? 1 : 0);
      end
    end
  end

  // The sender's credits keep the pool from overflowing. With POP_STAGE a slot is free
  // again only in the second cycle after its pop.
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !bypass) |-> (stored + int'(held_q) < DEPTH));

  // pops only from a queue with a head
  a_pop_has_head :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> head_valid[pop_queue]);

  // head view and output in FIFO order
  a_head_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (model[pop_queue].size() != 0) |-> head_valid[pop_queue]);
  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expect_valid_q);
  a_fifo_order :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> ({fold(
      out_data
  ), out_side} == expect_q));

  generate
    genvar g;
    for (g = 0; g < QUEUES; g++) begin : g_queue
      a_head_side :
      assert property (@(posedge clk) disable iff (!rst_n)
          (model[g].size() != 0) |->
          (head_valid[g] && head_side[g*SIDE_BITS+:SIDE_BITS] == model[g][0][SIDE_BITS-1:0]));

      // head and second views exactly as the stored entries, as proved in dv/formal
      a_head_valid_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          head_valid[g] == (model[g].size() != 0 || (wr_valid && wr_queue == g)));
      a_second_valid_exact :
      assert property (@(posedge clk) disable iff (!rst_n)
          second_valid[g] == (model[g].size() > 1 || (model[g].size() == 1 && wr_valid && wr_queue == g)));
      a_second_side :
      assert property (@(posedge clk) disable iff (!rst_n)
          (model[g].size() > 1) |->
          (second_side[g*SIDE_BITS+:SIDE_BITS] == model[g][1][SIDE_BITS-1:0]));

      // stored entries without the write of the cycle
      a_stored_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          stored_head_valid[g] == (model[g].size() != 0) && (model[g].size() == 0
          || stored_head_side[g*SIDE_BITS+:SIDE_BITS] == model[g][0][SIDE_BITS-1:0]));
      a_stored_second :
      assert property (@(posedge clk) disable iff (!rst_n)
          stored_second_valid[g] == (model[g].size() > 1) && (model[g].size() < 2
          || stored_second_side[g*SIDE_BITS+:SIDE_BITS] == model[g][1][SIDE_BITS-1:0]));
    end
  endgenerate

  // without the bypass a flit must wait one cycle in an empty queue
  if (BYPASS == 0) begin : g_no_bypass
    a_no_bypass_pop :
    assert property (@(posedge clk) disable iff (!rst_n) !bypass);
  end

  a_depth_power_of_two :
  assert property (@(posedge clk) (DEPTH & (DEPTH - 1)) == 0);

endmodule

bind rvr_pool rvr_pool_chk #(
    .DEPTH(DEPTH),
    .QUEUES(QUEUES),
    .DATA_BITS(DATA_BITS),
    .SIDE_BITS(SIDE_BITS),
    .BYPASS(BYPASS),
    .POP_STAGE(POP_STAGE)
) u_rvr_pool_chk (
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
    .stored_head_valid(stored_head_valid),
    .stored_head_side(stored_head_side),
    .stored_second_valid(stored_second_valid),
    .stored_second_side(stored_second_side),
    .pop_valid(pop_valid),
    .pop_queue(pop_queue),
    .out_valid(out_valid),
    .out_data(out_data),
    .out_side(out_side)
);
