// Flit pool with per-queue linked lists.
// Flit data sits in one register file, and the per-flit sideband, the next pointers
// and a FIFO of free slots sit in flops. Every queue keeps its head slot, the slot
// after it and the head sideband in registers, so a pop only moves the second slot up
// and reads one next pointer, and back-to-back pops of one queue run at full rate.
// A flit written to an empty queue is its head in the same cycle and, with BYPASS set,
// is passed straight to the output register when it is popped at once. The sideband of the
// entry behind each head is shown as well, so that a user can act on the next packet
// while the current one sends its tail. The stored head and second entries are also
// shown without the write of the cycle, for a user that checks the written flit on a
// path of its own. DEPTH must be a power of two, because the free-slot pointers wrap
// by overflow. With POP_STAGE set, the queue counts and the free list take a registered
// copy of the pop one cycle later, which keeps the pop off their adders and enables.
module rvr_pool #(
    parameter integer DEPTH = 64,
    parameter integer QUEUES = 12,
    parameter integer DATA_BITS = 512,
    parameter integer SIDE_BITS = 8,
    parameter integer BYPASS = 1,
    parameter integer POP_STAGE = 0
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        wr_valid,
    input  wire [  $clog2(QUEUES)-1:0] wr_queue,
    input  wire [       DATA_BITS-1:0] wr_data,
    input  wire [       SIDE_BITS-1:0] wr_side,
    output wire [          QUEUES-1:0] head_valid,
    output wire [QUEUES*SIDE_BITS-1:0] head_side,
    output wire [          QUEUES-1:0] second_valid,
    output wire [QUEUES*SIDE_BITS-1:0] second_side,
    output wire [          QUEUES-1:0] stored_head_valid,
    output wire [QUEUES*SIDE_BITS-1:0] stored_head_side,
    output wire [          QUEUES-1:0] stored_second_valid,
    output wire [QUEUES*SIDE_BITS-1:0] stored_second_side,
    input  wire                        pop_valid,
    input  wire [  $clog2(QUEUES)-1:0] pop_queue,
    output reg                         out_valid,
    output wire [       DATA_BITS-1:0] out_data,
    output reg  [       SIDE_BITS-1:0] out_side
);

  localparam integer ADDR_BITS = $clog2(DEPTH);
  localparam integer QUEUE_BITS = $clog2(QUEUES);
  localparam integer COUNT_BITS = $clog2(DEPTH + 1);
  localparam [COUNT_BITS-1:0] COUNT_ONE = 1;
  localparam [COUNT_BITS-1:0] COUNT_TWO = 2;
  localparam [COUNT_BITS-1:0] COUNT_THREE = 3;

  // per-queue list state
  reg     [COUNT_BITS-1:0] queue_count_q [0:QUEUES-1];
  reg     [ ADDR_BITS-1:0] head_addr_q   [0:QUEUES-1];
  reg     [ ADDR_BITS-1:0] second_addr_q [0:QUEUES-1];
  reg     [ ADDR_BITS-1:0] tail_addr_q   [0:QUEUES-1];
  reg     [ SIDE_BITS-1:0] head_side_q   [0:QUEUES-1];
  reg     [ SIDE_BITS-1:0] second_side_q [0:QUEUES-1];

  // per-slot storage, written before it is read
  reg     [ ADDR_BITS-1:0] next_mem      [ 0:DEPTH-1];
  reg     [ SIDE_BITS-1:0] side_mem      [ 0:DEPTH-1];
  reg     [ SIDE_BITS-1:0] next_side_mem [ 0:DEPTH-1];

  // free slots
  reg     [ ADDR_BITS-1:0] free_mem      [ 0:DEPTH-1];
  reg     [ ADDR_BITS-1:0] free_rd_q;
  reg     [ ADDR_BITS-1:0] free_wr_q;
  reg     [COUNT_BITS-1:0] used_q;

  wire    [ DATA_BITS-1:0] rf_rdata;

  integer                  q;
  integer                  s;

  // registered pop, with POP_STAGE set
  wire                     free_valid;
  wire    [ ADDR_BITS-1:0] free_addr;
  wire    [    QUEUES-1:0] count_pop;
  wire    [    QUEUES-1:0] held_pop;

  // head view with write bypass
  wire    [    QUEUES-1:0] queue_empty;
  wire    [    QUEUES-1:0] count_one;
  wire    [    QUEUES-1:0] count_two;
  wire    [    QUEUES-1:0] count_more;
  wire    [    QUEUES-1:0] write_hit;
  wire    [    QUEUES-1:0] pop_hit;
  wire    [ SIDE_BITS-1:0] head_side_view[0:QUEUES-1];

  genvar g;
  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_head
      localparam [QUEUE_BITS-1:0] QUEUE_ID = g;

      // A count still holds the pop of the cycle before when held_pop is set.
      assign queue_empty[g] = held_pop[g] ? (queue_count_q[g] == COUNT_ONE)
          : (queue_count_q[g] == {COUNT_BITS{1'b0}});
      assign count_one[g] = held_pop[g] ? (queue_count_q[g] == COUNT_TWO)
          : (queue_count_q[g] == COUNT_ONE);
      assign count_two[g] = held_pop[g] ? (queue_count_q[g] == COUNT_THREE)
          : (queue_count_q[g] == COUNT_TWO);
      assign count_more[g] = held_pop[g] ? (queue_count_q[g] > COUNT_TWO)
          : (queue_count_q[g] > COUNT_ONE);
      assign write_hit[g] = wr_valid && (wr_queue == QUEUE_ID);
      assign pop_hit[g] = pop_valid && (pop_queue == QUEUE_ID);
      assign head_valid[g] = !queue_empty[g] || write_hit[g];
      assign head_side_view[g] = queue_empty[g] ? wr_side : head_side_q[g];
      assign head_side[g*SIDE_BITS+:SIDE_BITS] = head_side_view[g];
      assign second_valid[g] = count_more[g] || (count_one[g] && write_hit[g]);
      assign second_side[g*SIDE_BITS+:SIDE_BITS] = count_one[g] ? wr_side : second_side_q[g];
      assign stored_head_side[g*SIDE_BITS+:SIDE_BITS] = head_side_q[g];
      assign stored_second_side[g*SIDE_BITS+:SIDE_BITS] = second_side_q[g];
    end
  endgenerate

  // slot allocation and release
  wire                 bypass;
  wire                 alloc;
  wire                 release_slot;
  wire [ADDR_BITS-1:0] alloc_addr;
  wire [ADDR_BITS-1:0] release_addr;
  wire [ADDR_BITS-1:0] pop_second;
  wire [SIDE_BITS-1:0] refill_side;
  wire [ADDR_BITS-1:0] refill_next;
  wire [SIDE_BITS-1:0] refill_next_side;

  // A user that never pops a flit in the cycle it is written clears BYPASS, which
  // removes a flit register and takes the pop off the write enable.
  generate
    if (BYPASS != 0) begin : g_bypass
      assign bypass = wr_valid && pop_valid && (wr_queue == pop_queue) && queue_empty[wr_queue];
    end else begin : g_no_bypass
      assign bypass = 1'b0;
    end
  endgenerate
  assign alloc = wr_valid && !bypass;
  assign release_slot = pop_valid && !bypass;
  assign alloc_addr = free_mem[free_rd_q];
  assign release_addr = head_addr_q[pop_queue];
  assign pop_second = second_addr_q[pop_queue];
  assign refill_side = side_mem[pop_second];
  assign refill_next = next_mem[pop_second];
  assign refill_next_side = next_side_mem[pop_second];

  // The stored flags come from the same count as the head view. With POP_STAGE they
  // are registers of their own, so the allocator reading them does not wait for the
  // compare against the pop held back.
  generate
    if (POP_STAGE != 0) begin : g_pop_stage
      reg                  pop_valid_q;
      reg [QUEUE_BITS-1:0] pop_queue_q;
      reg [ ADDR_BITS-1:0] pop_slot_q;
      reg [    QUEUES-1:0] head_flag_q;
      reg [    QUEUES-1:0] second_flag_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pop_valid_q <= 1'b0;
          pop_queue_q <= {QUEUE_BITS{1'b0}};
          pop_slot_q  <= {ADDR_BITS{1'b0}};
        end else begin
          pop_valid_q <= release_slot;
          pop_queue_q <= pop_queue;
          pop_slot_q  <= release_addr;
        end
      end

      for (g = 0; g < QUEUES; g = g + 1) begin : g_flag
        localparam [QUEUE_BITS-1:0] QUEUE_ID = g;
        wire grow;
        wire shrink;

        assign held_pop[g] = pop_valid_q && (pop_queue_q == QUEUE_ID);
        assign count_pop[g] = held_pop[g];
        assign grow = write_hit[g] && !bypass;
        assign shrink = pop_hit[g] && !bypass;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            head_flag_q[g]   <= 1'b0;
            second_flag_q[g] <= 1'b0;
          end else if (grow && !shrink) begin
            head_flag_q[g]   <= 1'b1;
            second_flag_q[g] <= !queue_empty[g];
          end else if (shrink && !grow) begin
            head_flag_q[g]   <= count_more[g];
            second_flag_q[g] <= count_more[g] && !count_two[g];
          end
        end
      end

      assign free_valid = pop_valid_q;
      assign free_addr = pop_slot_q;
      assign stored_head_valid = head_flag_q;
      assign stored_second_valid = second_flag_q;
    end else begin : g_pop_now
      assign held_pop = {QUEUES{1'b0}};
      assign count_pop = pop_hit & {QUEUES{!bypass}};
      assign free_valid = release_slot;
      assign free_addr = release_addr;
      assign stored_head_valid = ~queue_empty;
      assign stored_second_valid = count_more;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_rd_q <= {ADDR_BITS{1'b0}};
      free_wr_q <= {ADDR_BITS{1'b0}};
      used_q    <= {COUNT_BITS{1'b0}};
      for (s = 0; s < DEPTH; s = s + 1) begin
        free_mem[s] <= s[ADDR_BITS-1:0];
      end
    end else begin
      if (alloc) begin
        free_rd_q <= free_rd_q + 1'b1;
      end
      if (free_valid) begin
        free_mem[free_wr_q] <= free_addr;
        free_wr_q <= free_wr_q + 1'b1;
      end
      used_q <= used_q + {{(COUNT_BITS - 1) {1'b0}}, alloc} - {{(COUNT_BITS - 1) {1'b0}}, free_valid};
    end
  end

  // slot sideband and links
  always @(posedge clk) begin
    if (alloc) begin
      side_mem[alloc_addr] <= wr_side;
      if (!queue_empty[wr_queue]) begin
        next_mem[tail_addr_q[wr_queue]] <= alloc_addr;
        next_side_mem[tail_addr_q[wr_queue]] <= wr_side;
      end
    end
  end

  // Next head and second entries of each queue, worked out with and without a pop.
  // The pop only selects between them, because it comes late from the user's grant.
  wire [ADDR_BITS-1:0] next_head_addr  [0:QUEUES-1];
  wire [SIDE_BITS-1:0] next_head_side  [0:QUEUES-1];
  wire [ADDR_BITS-1:0] next_second_addr[0:QUEUES-1];
  wire [SIDE_BITS-1:0] next_second_side[0:QUEUES-1];
  wire [   QUEUES-1:0] take_write;

  generate
    for (g = 0; g < QUEUES; g = g + 1) begin : g_next
      wire                 take_pop;
      wire [ADDR_BITS-1:0] popped_head_addr;
      wire [SIDE_BITS-1:0] popped_head_side;
      wire [ADDR_BITS-1:0] popped_second_addr;
      wire [SIDE_BITS-1:0] popped_second_side;
      wire [ADDR_BITS-1:0] kept_head_addr;
      wire [SIDE_BITS-1:0] kept_head_side;
      wire [ADDR_BITS-1:0] kept_second_addr;
      wire [SIDE_BITS-1:0] kept_second_side;

      assign take_pop = pop_hit[g] && !bypass;
      assign take_write[g] = write_hit[g] && !bypass;

      // after a pop
      assign popped_head_addr = count_one[g] ? alloc_addr : second_addr_q[g];
      assign popped_head_side = count_one[g] ? wr_side : refill_side;
      assign popped_second_addr = count_one[g] ? second_addr_q[g]
          : count_two[g] ? alloc_addr : refill_next;
      assign popped_second_side = count_one[g] ? second_side_q[g]
          : count_two[g] ? wr_side : refill_next_side;

      // without a pop
      assign kept_head_addr = (take_write[g] && queue_empty[g]) ? alloc_addr : head_addr_q[g];
      assign kept_head_side = (take_write[g] && queue_empty[g]) ? wr_side : head_side_q[g];
      assign kept_second_addr = (take_write[g] && count_one[g]) ? alloc_addr : second_addr_q[g];
      assign kept_second_side = (take_write[g] && count_one[g]) ? wr_side : second_side_q[g];

      assign next_head_addr[g] = take_pop ? popped_head_addr : kept_head_addr;
      assign next_head_side[g] = take_pop ? popped_head_side : kept_head_side;
      assign next_second_addr[g] = take_pop ? popped_second_addr : kept_second_addr;
      assign next_second_side[g] = take_pop ? popped_second_side : kept_second_side;
    end
  endgenerate

  // list update
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        queue_count_q[q] <= {COUNT_BITS{1'b0}};
        head_addr_q[q]   <= {ADDR_BITS{1'b0}};
        second_addr_q[q] <= {ADDR_BITS{1'b0}};
        tail_addr_q[q]   <= {ADDR_BITS{1'b0}};
        head_side_q[q]   <= {SIDE_BITS{1'b0}};
        second_side_q[q] <= {SIDE_BITS{1'b0}};
      end
    end else begin
      for (q = 0; q < QUEUES; q = q + 1) begin
        queue_count_q[q] <= queue_count_q[q]
            + {{(COUNT_BITS - 1) {1'b0}}, take_write[q]}
            - {{(COUNT_BITS - 1) {1'b0}}, count_pop[q]};
        if (take_write[q]) begin
          tail_addr_q[q] <= alloc_addr;
        end
        head_addr_q[q]   <= next_head_addr[q];
        head_side_q[q]   <= next_head_side[q];
        second_addr_q[q] <= next_second_addr[q];
        second_side_q[q] <= next_second_side[q];
      end
    end
  end

  // flit data
  rvr_rf_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(DATA_BITS)
  ) u_data (
      .clk(clk),
      .we(alloc),
      .waddr(alloc_addr),
      .wdata(wr_data),
      .re(release_slot),
      .raddr(release_addr),
      .rdata(rf_rdata)
  );

  // output register
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_side  <= {SIDE_BITS{1'b0}};
    end else begin
      out_valid <= pop_valid;
      if (pop_valid) begin
        out_side <= head_side_view[pop_queue];
      end
    end
  end

  generate
    if (BYPASS != 0) begin : g_bypass_data
      reg                 bypass_q;
      reg [DATA_BITS-1:0] bypass_data_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) bypass_q <= 1'b0;
        else bypass_q <= bypass;
      end

      // The bypass copy needs no reset, because bypass_q selects it only after a write.
      always @(posedge clk) begin
        if (bypass) begin
          bypass_data_q <= wr_data;
        end
      end

      assign out_data = bypass_q ? bypass_data_q : rf_rdata;
    end else begin : g_rf_data
      assign out_data = rf_rdata;
    end
  endgenerate

endmodule
