// Bound checkers for rvr_tile and its row allocator

// Column channel framing, one packet per (column channel, class-level) lane at a time,
// and row pool occupancy against the input's row credits
module rvr_tile_chk #(
    parameter integer TILE_DIM   = 4,
    parameter integer TILE_BITS  = 2,
    parameter integer PORT_BITS  = 4,
    parameter integer VC_BITS    = 4,
    parameter integer QL_BITS    = 4,
    parameter integer QUEUES     = 12,
    parameter integer ROW_RSV    = 5,
    parameter integer ROW_SHARED = 4
) (
    input wire                          clk,
    input wire                          rst_n,
    input wire [         TILE_BITS-1:0] cfg_tile_col,
    input wire [          TILE_DIM-1:0] inp_row_valid_s6,
    input wire [TILE_DIM*TILE_BITS-1:0] inp_row_col_s6,
    input wire [  TILE_DIM*VC_BITS-1:0] inp_row_vc_s6,
    input wire [          TILE_DIM-1:0] inp_row_pool_s6,
    input wire [          TILE_DIM-1:0] pop_valid,
    input wire [  TILE_DIM*VC_BITS-1:0] pop_queue,
    input wire [          TILE_DIM-1:0] pop_pool_bit,
    input wire [          TILE_DIM-1:0] til_col_valid_s8,
    input wire [          TILE_DIM-1:0] til_col_head_s8,
    input wire [          TILE_DIM-1:0] til_col_tail_s8,
    input wire [          TILE_DIM-1:0] til_col_stomp_s8,
    input wire [  TILE_DIM*QL_BITS-1:0] til_col_ql_s8,
    input wire [TILE_DIM*PORT_BITS-1:0] til_col_inport_s8,
    input wire [  TILE_DIM*VC_BITS-1:0] til_col_invc_s8
);

  reg                         owned       [TILE_DIM][QUEUES];
  reg [PORT_BITS+VC_BITS-1:0] owner       [TILE_DIM][QUEUES];
  reg                         violation_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int j = 0; j < TILE_DIM; j++) for (int q = 0; q < QUEUES; q++) owned[j][q] <= 1'b0;
      violation_q <= 1'b0;
    end else begin
      violation_q <= 1'b0;
      for (int j = 0; j < TILE_DIM; j++) begin
        if (til_col_valid_s8[j]) begin
          automatic int ql = til_col_ql_s8[j*QL_BITS+:QL_BITS];
          automatic
          logic [PORT_BITS+VC_BITS-1:0]
          who = {
            til_col_inport_s8[j*PORT_BITS+:PORT_BITS], til_col_invc_s8[j*VC_BITS+:VC_BITS]
          };
          if (ql >= QUEUES) begin
            violation_q <= 1'b1;
          end else if (til_col_head_s8[j]) begin
            if (owned[j][ql]) violation_q <= 1'b1;
            owned[j][ql] <= !til_col_tail_s8[j];
            owner[j][ql] <= who;
          end else begin
            if (!owned[j][ql] || owner[j][ql] != who) violation_q <= 1'b1;
            if (til_col_tail_s8[j]) owned[j][ql] <= 1'b0;
          end
        end
      end
    end
  end

  a_lane_not_interleaved :
  assert property (@(posedge clk) disable iff (!rst_n) !violation_q);

  a_stomp_on_tail :
  assert property (@(posedge clk) disable iff (!rst_n)
      (til_col_valid_s8 & til_col_stomp_s8 & ~til_col_tail_s8) == '0);

  // row pool flits held on each kind of row credit, pool bit 0 reserved
  int   row_rsv_used   [TILE_DIM][QUEUES];
  int   row_shared_used[TILE_DIM];
  logic row_overdrawn;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < TILE_DIM; i++) begin
        row_shared_used[i] <= 0;
        for (int q = 0; q < QUEUES; q++) row_rsv_used[i][q] <= 0;
      end
    end else begin
      for (int i = 0; i < TILE_DIM; i++) begin
        automatic bit take = inp_row_valid_s6[i] &&
            inp_row_col_s6[i*TILE_BITS+:TILE_BITS] == cfg_tile_col;
        automatic int write_queue = inp_row_vc_s6[i*VC_BITS+:VC_BITS];
        automatic int popped_queue = pop_queue[i*VC_BITS+:VC_BITS];
        row_shared_used[i] <= row_shared_used[i] + int'(take && inp_row_pool_s6[i])
            - int'(pop_valid[i] && pop_pool_bit[i]);
        for (int q = 0; q < QUEUES; q++) begin
          row_rsv_used[i][q] <= row_rsv_used[i][q]
              + int'(take && !inp_row_pool_s6[i] && write_queue == q)
              - int'(pop_valid[i] && !pop_pool_bit[i] && popped_queue == q);
        end
      end
    end
  end

  always_comb begin
    row_overdrawn = 1'b0;
    for (int i = 0; i < TILE_DIM; i++) begin
      if (row_shared_used[i] > ROW_SHARED || row_shared_used[i] < 0) row_overdrawn = 1'b1;
      for (int q = 0; q < QUEUES; q++)
        if (row_rsv_used[i][q] > ROW_RSV || row_rsv_used[i][q] < 0) row_overdrawn = 1'b1;
    end
  end

  a_row_credits_kept :
  assert property (@(posedge clk) disable iff (!rst_n) !row_overdrawn);

endmodule

// Longest ready-to-go count over every allocator instance, for one print at the end
package rvr_tile_chk_pkg;
  int worst_ready;
  int bound;
  bit printed;
endpackage

// Allocator: exclusivity, lanes, turns, column credits and the row-pool head bound
module rvr_tile_alloc_chk #(
    parameter integer TILE_DIM    = 4,
    parameter integer QUEUES      = 12,
    parameter integer RSV_BITS    = 3,
    parameter integer SHARED_BITS = 5,
    parameter integer POOL_RSV    = 4,
    parameter integer SHARED      = 16,
    parameter integer QUEUE_BITS  = 4,
    parameter integer QL_BITS     = 4,
    parameter integer CLASS_BITS  = 2,
    parameter integer LEVEL_BITS  = 2,
    parameter integer LEVELS      = 3,
    parameter integer AGE_T3      = 16
) (
    input wire                                   clk,
    input wire                                   rst_n,
    input wire [              $clog2(TILE_DIM)-1:0] cfg_tile_col,
    input wire [                   TILE_DIM-1:0] inp_row_valid_s6,
    input wire [  TILE_DIM*$clog2(TILE_DIM)-1:0] inp_row_col_s6,
    input wire [        TILE_DIM*QUEUE_BITS-1:0] inp_row_vc_s6,
    input wire [  TILE_DIM*$clog2(TILE_DIM)-1:0] inp_row_orow_s6,
    input wire [        TILE_DIM*CLASS_BITS-1:0] inp_row_class_s6,
    input wire [        TILE_DIM*LEVEL_BITS-1:0] inp_row_level_s6,
    input wire [                   TILE_DIM-1:0] inp_row_head_s6,
    input wire [            TILE_DIM*QUEUES-1:0] til_head_valid,
    input wire [            TILE_DIM*QUEUES-1:0] til_head_head,
    input wire [TILE_DIM*QUEUES*$clog2(TILE_DIM)-1:0] til_head_orow,
    input wire [    TILE_DIM*QUEUES*QL_BITS-1:0] til_head_ql,
    input wire [                   TILE_DIM-1:0] til_pop_valid,
    input wire [        TILE_DIM*QUEUE_BITS-1:0] til_pop_queue,
    input wire [                     QUEUES-1:0] eligible        [TILE_DIM],
    input wire [                   TILE_DIM-1:0] column_head,
    input wire [                    QL_BITS-1:0] column_ql       [TILE_DIM],
    input wire [            TILE_DIM*QUEUES-1:0] lane_busy_q,
    input wire [            TILE_DIM*QUEUES-1:0] turn_valid_q,
    input wire [TILE_DIM*QUEUES*$clog2(TILE_DIM)-1:0] turn_pool_q,
    input wire [ TILE_DIM*QUEUES*QUEUE_BITS-1:0] turn_queue_q,
    input wire [                   TILE_DIM-1:0] til_launch_valid,
    input wire [  TILE_DIM*$clog2(TILE_DIM)-1:0] til_launch_pool,
    input wire [                   TILE_DIM-1:0] til_launch_cpool,
    input wire [   TILE_DIM*QUEUES*RSV_BITS-1:0] rsv_credit_q,
    input wire [       TILE_DIM*SHARED_BITS-1:0] shared_credit_q,
    input wire [                   TILE_DIM-1:0] out_ccrd_valid_q,
    input wire [           TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q,
    input wire [                   TILE_DIM-1:0] out_ccrd_pool_q,
    input wire [                   TILE_DIM-1:0] pick_valid_q,
    input wire [  TILE_DIM*$clog2(TILE_DIM)-1:0] pick_orow_q,
    input wire [           TILE_DIM*QL_BITS-1:0] pick_ql_q,
    input wire [          TILE_DIM*TILE_DIM-1:0] pick_at_q,
    input wire [  TILE_DIM*TILE_DIM*QL_BITS-1:0] pick_lane_q
);

  localparam integer TILE_BITS = $clog2(TILE_DIM);
  localparam integer HEADS = TILE_DIM * QUEUES;
  localparam integer PICK_SPAN = AGE_T3 + TILE_DIM + 1;
  localparam integer HEAD_BOUND = 2 * (2 * AGE_T3 + QUEUES * PICK_SPAN + TILE_DIM);
  localparam integer COUNT_BITS = $clog2(HEAD_BOUND + 2);

  // Head of each queue as the pool shows it: the stored head, or the row bus flit
  // that lands in an empty queue.
  logic [HEADS-1:0] view_valid;
  logic [HEADS-1:0] view_head;
  int               view_orow [HEADS];
  int               view_ql   [HEADS];

  always_comb begin
    for (int h = 0; h < HEADS; h++) begin
      automatic int p = h / QUEUES;
      automatic bit lands = !til_head_valid[h] && inp_row_valid_s6[p]
          && inp_row_col_s6[p*TILE_BITS+:TILE_BITS] == cfg_tile_col
          && inp_row_vc_s6[p*QUEUE_BITS+:QUEUE_BITS] == h % QUEUES;
      view_valid[h] = til_head_valid[h] || lands;
      if (til_head_valid[h]) begin
        view_head[h] = til_head_head[h];
        view_orow[h] = til_head_orow[h*TILE_BITS+:TILE_BITS];
        view_ql[h]   = til_head_ql[h*QL_BITS+:QL_BITS];
      end else begin
        view_head[h] = inp_row_head_s6[p];
        view_orow[h] = inp_row_orow_s6[p*TILE_BITS+:TILE_BITS];
        view_ql[h] = inp_row_class_s6[p*CLASS_BITS+:CLASS_BITS] * LEVELS
            + inp_row_level_s6[p*LEVEL_BITS+:LEVEL_BITS];
      end
    end
  end

  // every popped pool feeds exactly one column channel
  logic [TILE_DIM-1:0] launched_pools;
  logic                pool_twice;

  always_comb begin
    launched_pools = '0;
    pool_twice = 1'b0;
    for (int j = 0; j < TILE_DIM; j++) begin
      if (til_launch_valid[j]) begin
        automatic int p = til_launch_pool[j*TILE_BITS+:TILE_BITS];
        if (launched_pools[p]) pool_twice = 1'b1;
        launched_pools[p] = 1'b1;
      end
    end
  end

  a_one_column_per_pool :
  assert property (@(posedge clk) disable iff (!rst_n) !pool_twice);
  a_pops_match_launches :
  assert property (@(posedge clk) disable iff (!rst_n) launched_pools == til_pop_valid);

  // a registered pick still names a stored head when it pops
  generate
    genvar pp;
    for (pp = 0; pp < TILE_DIM; pp++) begin : g_pop
      a_pop_has_head :
      assert property (@(posedge clk) disable iff (!rst_n)
          til_pop_valid[pp] |->
          til_head_valid[pp*QUEUES+til_pop_queue[pp*QUEUE_BITS+:QUEUE_BITS]]);
    end
  endgenerate

  // a header takes a free lane only, and only its holder takes a lane with a turn
  generate
    genvar lane;
    for (lane = 0; lane < TILE_DIM; lane++) begin : g_lane
      wire [TILE_BITS-1:0] pool = til_launch_pool[lane*TILE_BITS+:TILE_BITS];
      wire [QUEUE_BITS-1:0] queue = til_pop_queue[pool*QUEUE_BITS+:QUEUE_BITS];
      wire [$clog2(HEADS)-1:0] at = lane * QUEUES + column_ql[lane];

      a_header_free_lane :
      assert property (@(posedge clk) disable iff (!rst_n)
          (til_launch_valid[lane] && column_head[lane]) |->
          !lane_busy_q[lane*QUEUES+column_ql[lane]]);
      a_turn_holder_only :
      assert property (@(posedge clk) disable iff (!rst_n)
          (til_launch_valid[lane] && column_head[lane] && turn_valid_q[at]) |->
          (turn_pool_q[at*TILE_BITS+:TILE_BITS] == pool
           && turn_queue_q[at*QUEUE_BITS+:QUEUE_BITS] == queue));
    end
  endgenerate

  // Cycles in which each head is ready to go: it has a reserved column credit for
  // its lane, and it is a body flit or a header whose lane is free and not turned
  // to another queue. The count restarts when the head pops.
  logic [COUNT_BITS-1:0] ready_count_q[HEADS];
  logic [     HEADS-1:0] ready;
  logic [     HEADS-1:0] popped;
  int                    worst_wait;

  always_comb begin
    for (int h = 0; h < HEADS; h++) begin
      automatic int p = h / QUEUES;
      automatic int q = h % QUEUES;
      automatic int j = view_orow[h];
      automatic int e = view_ql[h];
      automatic int at = j * QUEUES + e;
      automatic bit turn_own = !turn_valid_q[at] ||
          (turn_pool_q[at*TILE_BITS+:TILE_BITS] == p && turn_queue_q[at*QUEUE_BITS+:QUEUE_BITS] == q);
      ready[h] = view_valid[h] && e < QUEUES && rsv_credit_q[at*RSV_BITS+:RSV_BITS] != 0 &&
          (!view_head[h] || (!lane_busy_q[at] && turn_own));
      popped[h] = til_pop_valid[p] && til_pop_queue[p*QUEUE_BITS+:QUEUE_BITS] == q;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int h = 0; h < HEADS; h++) ready_count_q[h] <= '0;
    end else begin
      for (int h = 0; h < HEADS; h++) begin
        if (popped[h] || !view_valid[h]) ready_count_q[h] <= '0;
        else if (ready[h] && ready_count_q[h] != '1) ready_count_q[h] <= ready_count_q[h] + 1'b1;
      end
    end
  end

  // A body flit, or a header that holds its lane's turn, is in its own stretch and
  // stays ready until it pops. The holder of a turn is a header for that lane at
  // the head of its queue.
  logic [HEADS-1:0] own_stretch;
  logic [HEADS-1:0] holder_ok;

  always_comb begin
    for (int h = 0; h < HEADS; h++) begin
      automatic int at = view_orow[h] * QUEUES + view_ql[h];
      own_stretch[h] = !view_head[h] || (turn_valid_q[at] &&
          turn_pool_q[at*TILE_BITS+:TILE_BITS] == h / QUEUES &&
          turn_queue_q[at*QUEUE_BITS+:QUEUE_BITS] == h % QUEUES);
    end
    for (int l = 0; l < HEADS; l++) begin
      automatic int h = turn_pool_q[l*TILE_BITS+:TILE_BITS] * QUEUES + turn_queue_q[l*QUEUE_BITS+:QUEUE_BITS];
      holder_ok[l] = !turn_valid_q[l] || (h < HEADS && view_valid[h] && view_head[h] &&
          view_orow[h] * QUEUES + view_ql[h] == l);
    end
  end

  generate
    genvar hh;
    for (hh = 0; hh < HEADS; hh++) begin : g_bound
      a_head_bound :
      assert property (@(posedge clk) disable iff (!rst_n) ready_count_q[hh] <= HEAD_BOUND);
      a_own_stretch_ready :
      assert property (@(posedge clk) disable iff (!rst_n)
          (ready[hh] && own_stretch[hh] && !popped[hh]) |=> ready[hh]);
      a_turn_holder_waits :
      assert property (@(posedge clk) disable iff (!rst_n) holder_ok[hh]);
    end
  endgenerate

  // longest count seen, read by the switch test and printed once at the end
  always @(posedge clk) begin
    if (rst_n)
      for (int h = 0; h < HEADS; h++) begin
        if (int'(ready_count_q[h]) > worst_wait) worst_wait = int'(ready_count_q[h]);
      end
    if (worst_wait > rvr_tile_chk_pkg::worst_ready) rvr_tile_chk_pkg::worst_ready = worst_wait;
  end

  initial begin
    worst_wait = 0;
    rvr_tile_chk_pkg::bound = HEAD_BOUND;
  end

  final begin
    if (!rvr_tile_chk_pkg::printed && worst_wait == rvr_tile_chk_pkg::worst_ready) begin
      rvr_tile_chk_pkg::printed = 1'b1;
      $display("tile: longest row-pool head wait %0d cycles ready to go (bound %0d)",
               rvr_tile_chk_pkg::worst_ready, HEAD_BOUND);
    end
  end

  // every column arbiter's copy of a pick names the pick's column and lane
  generate
    genvar cj, cp;
    for (cj = 0; cj < TILE_DIM; cj++) begin : g_copy_column
      for (cp = 0; cp < TILE_DIM; cp++) begin : g_copy_pool
        localparam integer COPY = cj * TILE_DIM + cp;
        a_pick_copies :
        assert property (@(posedge clk) disable iff (!rst_n)
            pick_at_q[COPY] == (pick_valid_q[cp] && pick_orow_q[cp*TILE_BITS+:TILE_BITS] == cj)
            && pick_lane_q[COPY*QL_BITS+:QL_BITS] == pick_ql_q[cp*QL_BITS+:QL_BITS]);
      end
    end
  endgenerate

  // column pool credits stay between zero and full, so an underflow shows as out of range
  generate
    genvar j, q;
    for (j = 0; j < TILE_DIM; j++) begin : g_column
      a_shared_in_range :
      assert property (@(posedge clk) disable iff (!rst_n)
          shared_credit_q[j*SHARED_BITS+:SHARED_BITS] <= SHARED);
      a_shared_not_negative :
      assert property (@(posedge clk) disable iff (!rst_n)
          (til_launch_valid[j] && til_launch_cpool[j]) |->
          (shared_credit_q[j*SHARED_BITS+:SHARED_BITS] != 0));
      // a reserved take at zero uses the credit that arrives for its lane
      a_rsv_not_negative :
      assert property (@(posedge clk) disable iff (!rst_n)
          (til_launch_valid[j] && !til_launch_cpool[j]) |->
          (rsv_credit_q[(j*QUEUES+column_ql[j])*RSV_BITS+:RSV_BITS] != 0
           || (out_ccrd_valid_q[j] && !out_ccrd_pool_q[j]
               && out_ccrd_ql_q[j*QL_BITS+:QL_BITS] == column_ql[j])));
      for (q = 0; q < QUEUES; q++) begin : g_queue
        a_rsv_in_range :
        assert property (@(posedge clk) disable iff (!rst_n)
            rsv_credit_q[(j*QUEUES+q)*RSV_BITS+:RSV_BITS] <= POOL_RSV);
      end
    end
  endgenerate

endmodule

bind rvr_tile rvr_tile_chk #(
    .TILE_DIM  (TILE_DIM),
    .TILE_BITS (TILE_BITS),
    .PORT_BITS (PORT_BITS),
    .VC_BITS   (VC_BITS),
    .QL_BITS   (QL_BITS),
    .QUEUES    (QUEUES),
    .ROW_RSV   (ROW_POOL_RSV),
    .ROW_SHARED(POOL_FLITS - VCS * ROW_POOL_RSV)
) u_rvr_tile_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_tile_col(cfg_tile_col),
    .inp_row_valid_s6(inp_row_valid_s6),
    .inp_row_col_s6(inp_row_col_s6),
    .inp_row_vc_s6(inp_row_vc_s6),
    .inp_row_pool_s6(inp_row_pool_s6),
    .pop_valid(pop_valid),
    .pop_queue(pop_queue),
    .pop_pool_bit(pop_pool_bit),
    .til_col_valid_s8(til_col_valid_s8),
    .til_col_head_s8(til_col_head_s8),
    .til_col_tail_s8(til_col_tail_s8),
    .til_col_stomp_s8(til_col_stomp_s8),
    .til_col_ql_s8(til_col_ql_s8),
    .til_col_inport_s8(til_col_inport_s8),
    .til_col_invc_s8(til_col_invc_s8)
);

bind rvr_tile_alloc rvr_tile_alloc_chk #(
    .TILE_DIM(TILE_DIM),
    .QUEUES(QUEUES),
    .RSV_BITS(RSV_BITS),
    .SHARED_BITS(SHARED_BITS),
    .POOL_RSV(POOL_RSV),
    .SHARED(SHARED_FLITS),
    .QUEUE_BITS(QUEUE_BITS),
    .QL_BITS(QL_BITS),
    .CLASS_BITS(CLASS_BITS),
    .LEVEL_BITS(LEVEL_BITS),
    .LEVELS(LEVELS)
) u_rvr_tile_alloc_chk (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_tile_col(cfg_tile_col),
    .inp_row_valid_s6(inp_row_valid_s6),
    .inp_row_col_s6(inp_row_col_s6),
    .inp_row_vc_s6(inp_row_vc_s6),
    .inp_row_orow_s6(inp_row_orow_s6),
    .inp_row_class_s6(inp_row_class_s6),
    .inp_row_level_s6(inp_row_level_s6),
    .inp_row_head_s6(inp_row_head_s6),
    .til_head_valid(til_head_valid),
    .til_head_head(til_head_head),
    .til_head_orow(til_head_orow),
    .til_head_ql(til_head_ql),
    .til_pop_valid(til_pop_valid),
    .til_pop_queue(til_pop_queue),
    .eligible(eligible),
    .column_head(column_head),
    .column_ql(column_ql),
    .lane_busy_q(lane_busy_q),
    .turn_valid_q(turn_valid_q),
    .turn_pool_q(turn_pool_q),
    .turn_queue_q(turn_queue_q),
    .til_launch_valid(til_launch_valid),
    .til_launch_pool(til_launch_pool),
    .til_launch_cpool(til_launch_cpool),
    .rsv_credit_q(rsv_credit_q),
    .shared_credit_q(shared_credit_q),
    .out_ccrd_valid_q(out_ccrd_valid_q),
    .out_ccrd_ql_q(out_ccrd_ql_q),
    .out_ccrd_pool_q(out_ccrd_pool_q),
    .pick_valid_q(pick_valid_q),
    .pick_orow_q(pick_orow_q),
    .pick_ql_q(pick_ql_q),
    .pick_at_q(pick_at_q),
    .pick_lane_q(pick_lane_q)
);
