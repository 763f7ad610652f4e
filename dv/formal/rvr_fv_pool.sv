// Pool proof harness: one marked entry through the pool
module rvr_fv_pool #(
    parameter integer DEPTH = 4,
    parameter integer QUEUES = 2,
    parameter integer DATA_BITS = 2,
    parameter integer SIDE_BITS = 2,
    parameter integer BYPASS = 1,
    parameter integer POP_STAGE = 0
) (
    input wire                      clk,
    input wire                      wr_valid,
    input wire [$clog2(QUEUES)-1:0] wr_queue,
    input wire [     DATA_BITS-1:0] wr_data,
    input wire [     SIDE_BITS-1:0] wr_side,
    input wire                      pop_valid,
    input wire [$clog2(QUEUES)-1:0] pop_queue
);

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
      .SIDE_BITS(SIDE_BITS),
      .BYPASS(BYPASS),
      .POP_STAGE(POP_STAGE)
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

  // One write, picked by the solver, carries the mark (data and sideband all ones) and
  // every other write carries zeros. Because the pool never looks at the data, an
  // arbitrary marked entry leaving once and in order stands for every entry.
  localparam [DATA_BITS-1:0] DATA_MARK = {DATA_BITS{1'b1}};
  localparam [SIDE_BITS-1:0] SIDE_MARK = {SIDE_BITS{1'b1}};

  reg  [    COUNT_BITS-1:0] count_q      [QUEUES];
  reg  [    COUNT_BITS-1:0] stored_q;
  reg                       expect_valid_q;
  reg                       expect_mark_q;

  // marked entry: not yet written, stored with ahead_q entries in front, or gone
  reg                       mark_sent_q;
  reg                       mark_stored_q;
  reg  [$clog2(QUEUES)-1:0] mark_queue_q;
  reg  [    COUNT_BITS-1:0] ahead_q;

  wire                      mark_write;
  wire                      wr_mark = (wr_data == DATA_MARK) && (wr_side == SIDE_MARK);
  wire                      wr_empty = (count_q[wr_queue] == 0);
  wire                      bypass = (BYPASS != 0) && wr_valid && pop_valid && (wr_queue == pop_queue) && wr_empty;
  wire                      push = wr_valid && !bypass;
  wire                      pull = pop_valid && !bypass;
  wire                      mark_pull = mark_stored_q && pull && (pop_queue == mark_queue_q);
  wire                      mark_leaves = mark_pull && (ahead_q == 0);

  // With POP_STAGE the pool frees the slot of a pop one cycle later, so the slot still
  // counts against the depth for the user in the cycle after the pop.
  reg                       held_q;
  reg  [$clog2(QUEUES)-1:0] held_queue_q;
  wire [    COUNT_BITS-1:0] held = {{(COUNT_BITS - 1) {1'b0}}, held_q};

  assign mark_write = wr_valid && wr_mark;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int q = 0; q < QUEUES; q++) count_q[q] <= 0;
      stored_q <= 0;
      expect_valid_q <= 1'b0;
      expect_mark_q <= 1'b0;
      mark_sent_q <= 1'b0;
      mark_stored_q <= 1'b0;
      mark_queue_q <= 0;
      ahead_q <= 0;
      held_q <= 1'b0;
      held_queue_q <= 0;
    end else begin
      held_q <= (POP_STAGE != 0) && pull;
      held_queue_q <= pop_queue;
      expect_valid_q <= pop_valid;
      expect_mark_q <= (bypass && mark_write) || mark_leaves;

      for (int q = 0; q < QUEUES; q++) begin
        count_q[q] <= count_q[q] + (push && wr_queue == q) - (pull && pop_queue == q);
      end
      stored_q <= stored_q + push - pull;

      if (mark_write) mark_sent_q <= 1'b1;
      if (mark_write && push) begin
        mark_stored_q <= 1'b1;
        mark_queue_q <= wr_queue;
        ahead_q <= count_q[wr_queue] - (pull && pop_queue == wr_queue);
      end else if (mark_leaves) begin
        mark_stored_q <= 1'b0;
      end else if (mark_pull) begin
        ahead_q <= ahead_q - 1'b1;
      end
    end
  end

  // the user's side of the interface: credits bound the pool, pops name a head
  always @* begin
    if (rst_n) begin
      assume (!push || stored_q + held < DEPTH);
      if (BYPASS == 0) assume (!pop_valid || count_q[pop_queue] != 0);
      assume (!pop_valid || head_valid[pop_queue]);
      assume (!wr_valid || wr_mark || (wr_data == 0 && wr_side == 0));
      assume (!(mark_sent_q && mark_write));
    end
  end

  // output: the mark leaves once, after the entries in front of it
  always @* begin
    if (rst_n) begin
      assert (out_valid == expect_valid_q);
      assert (!out_valid || out_data == (expect_mark_q ? DATA_MARK : 0));
      assert (!out_valid || out_side == (expect_mark_q ? SIDE_MARK : 0));
    end
  end

  // head and second views
  for (genvar g = 0; g < QUEUES; g++) begin : g_queue
    wire write_hit = wr_valid && wr_queue == g;
    wire [COUNT_BITS-1:0] count = count_q[g];
    wire mark_here = mark_stored_q && mark_queue_q == g;
    wire [SIDE_BITS-1:0] head_view = head_side[g*SIDE_BITS+:SIDE_BITS];
    wire [SIDE_BITS-1:0] second_view = second_side[g*SIDE_BITS+:SIDE_BITS];

    always @* begin
      if (rst_n) begin
        assert (head_valid[g] == (count != 0 || write_hit));
        assert (count == 0 || head_view == ((mark_here && ahead_q == 0) ? SIDE_MARK : 0));
        assert (second_valid[g] == (count > 1 || (count == 1 && write_hit)));
        assert (dut.stored_head_valid[g] == (count != 0));
        assert (dut.stored_second_valid[g] == (count > 1));
        assert (count < 2 || second_view == ((mark_here && ahead_q == 1) ? SIDE_MARK : 0));
      end
    end
  end

  // helper invariants for the induction: the lists, the free FIFO and the stored
  // values, read from the pool's own state
  localparam integer ADDR_BITS = $clog2(DEPTH);

  reg [ADDR_BITS-1:0] list_slot[QUEUES][DEPTH];
  reg [COUNT_BITS:0] owners[DEPTH];
  reg [ADDR_BITS-1:0] free_slot;
  wire [ADDR_BITS-1:0] held_slot;

  if (POP_STAGE != 0) begin : g_held
    assign held_slot = dut.g_pop_stage.pop_slot_q;
  end else begin : g_none_held
    assign held_slot = {ADDR_BITS{1'b0}};
  end
  reg [COUNT_BITS+1:0] count_total;

  always @* begin
    count_total = 0;
    for (int q = 0; q < QUEUES; q++) count_total = count_total + count_q[q];
    for (int q = 0; q < QUEUES; q++) begin
      list_slot[q][0] = dut.head_addr_q[q];
      list_slot[q][1] = dut.second_addr_q[q];
      for (int k = 2; k < DEPTH; k++) list_slot[q][k] = dut.next_mem[list_slot[q][k-1]];
    end
    for (int s = 0; s < DEPTH; s++) begin
      owners[s] = 0;
      for (int i = 0; i < DEPTH; i++) begin
        free_slot = dut.free_rd_q + i[ADDR_BITS-1:0];
        if (i < DEPTH - stored_q - held && dut.free_mem[free_slot] == s) owners[s] = owners[s] + 1'b1;
      end
      if (held_q && held_slot == s) owners[s] = owners[s] + 1'b1;
      for (int q = 0; q < QUEUES; q++) begin
        for (int k = 0; k < DEPTH; k++) begin
          if (k < count_q[q] && list_slot[q][k] == s) owners[s] = owners[s] + 1'b1;
        end
      end
    end
  end

  function automatic marked(input integer q, input integer k);
    marked = mark_stored_q && mark_queue_q == q && ahead_q == k;
  endfunction

  always @* begin
    if (rst_n) begin
      assert (dut.used_q == stored_q + held);
      assert (stored_q + held <= DEPTH);
      assert (count_total == stored_q);
      assert (dut.free_wr_q - dut.free_rd_q == ADDR_BITS'(DEPTH - stored_q - held));
      for (int s = 0; s < DEPTH; s++) assert (owners[s] == 1);
      for (int q = 0; q < QUEUES; q++) begin
        assert (dut.queue_count_q[q] == count_q[q] + (held_q && held_queue_q == q));
        if (count_q[q] != 0) begin
          assert (dut.tail_addr_q[q] == list_slot[q][count_q[q]-1]);
          assert (dut.head_side_q[q] == (marked(q, 0) ? SIDE_MARK : 0));
        end
        if (count_q[q] > 1) assert (dut.second_side_q[q] == (marked(q, 1) ? SIDE_MARK : 0));
        for (int k = 0; k < DEPTH; k++) begin
          if (k < count_q[q]) begin
            assert (dut.side_mem[list_slot[q][k]] == (marked(q, k) ? SIDE_MARK : 0));
            assert (dut.u_data.g_flop.mem[list_slot[q][k]] == (marked(q, k) ? DATA_MARK : 0));
          end
          if (k + 1 < count_q[q]) begin
            assert (dut.next_side_mem[list_slot[q][k]] == (marked(q, k + 1) ? SIDE_MARK : 0));
          end
        end
      end
      if (mark_stored_q) assert (mark_sent_q && ahead_q < count_q[mark_queue_q]);
      if (expect_mark_q) assert (!mark_stored_q && mark_sent_q);
    end
  end

  if (BYPASS != 0) begin : g_bypass_state
    always @* begin
      if (rst_n) assert (!dut.g_bypass_data.bypass_q || expect_valid_q);
    end
  end

  // reachability
  always @* begin
    if (rst_n) begin
      cover (stored_q == DEPTH);
      cover (count_q[0] == DEPTH);
      if (BYPASS != 0) cover (bypass);
      if (POP_STAGE != 0) cover (held_q && push && stored_q + held == DEPTH - 1);
      cover (out_valid && push && pull);
      cover (out_valid && expect_mark_q && mark_sent_q && stored_q == DEPTH - 1);
    end
  end

endmodule
