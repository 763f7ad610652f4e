// Row arbitration of one tile, in two cycles.
// Each pool first picks one eligible queue and registers the pick. In the next cycle
// each column channel grants one of the registered picks that target it, after the
// lane, turn and credit of every pick are checked again against that cycle's state,
// and the winners pop. While a pick waits, its queue offers the entry behind its head,
// so one queue still sends a flit every cycle. A pick that loses to another pool is
// held, and one that fails the second check is dropped. When a packet's tail leaves a
// lane that other queue heads wait for, the lane's turn goes to the next of them in
// circular order, so no queue can keep a lane from the others. The pools show only
// their stored entries, and the flit that the row bus writes in the pick cycle is
// checked once per pool from the row bus fields, beside the checks of the stored ones.
// Every column arbiter keeps its own copy of each pick's column and lane, so that the
// second check of a column reads only that column's lanes. The first check and pick
// of each pool is an rvr_tile_alloc_pool, the column side is rvr_tile_alloc_columns,
// and this module only wires them.
module rvr_tile_alloc #(
    parameter integer TILE_DIM = 4,
    parameter integer TILE_BITS = 2,
    parameter integer QUEUES = 12,
    parameter integer QUEUE_BITS = 4,
    parameter integer QL_BITS = 4,
    parameter integer CLASS_BITS = 2,
    parameter integer LEVEL_BITS = 2,
    parameter integer LEVELS = 3,
    parameter integer POOL_FLITS = 64,
    parameter integer POOL_RSV = 5
) (
    input wire clk,
    input wire rst_n,
    input wire [TILE_BITS-1:0] cfg_tile_col,

    // stored row pool heads, index pool*QUEUES + queue
    input wire [          TILE_DIM*QUEUES-1:0] til_head_valid,
    input wire [          TILE_DIM*QUEUES-1:0] til_head_head,
    input wire [          TILE_DIM*QUEUES-1:0] til_head_tail,
    input wire [TILE_DIM*QUEUES*TILE_BITS-1:0] til_head_orow,
    input wire [  TILE_DIM*QUEUES*QL_BITS-1:0] til_head_ql,

    // stored entries behind the heads
    input wire [          TILE_DIM*QUEUES-1:0] til_second_valid,
    input wire [          TILE_DIM*QUEUES-1:0] til_second_head,
    input wire [          TILE_DIM*QUEUES-1:0] til_second_tail,
    input wire [TILE_DIM*QUEUES*TILE_BITS-1:0] til_second_orow,
    input wire [  TILE_DIM*QUEUES*QL_BITS-1:0] til_second_ql,

    // row bus, one lane per pool
    input wire [           TILE_DIM-1:0] inp_row_valid_s6,
    input wire [ TILE_DIM*TILE_BITS-1:0] inp_row_col_s6,
    input wire [TILE_DIM*QUEUE_BITS-1:0] inp_row_vc_s6,
    input wire [ TILE_DIM*TILE_BITS-1:0] inp_row_orow_s6,
    input wire [TILE_DIM*CLASS_BITS-1:0] inp_row_class_s6,
    input wire [TILE_DIM*LEVEL_BITS-1:0] inp_row_level_s6,
    input wire [           TILE_DIM-1:0] inp_row_head_s6,
    input wire [           TILE_DIM-1:0] inp_row_tail_s6,

    // pops, one per pool
    output wire [           TILE_DIM-1:0] til_pop_valid,
    output wire [TILE_DIM*QUEUE_BITS-1:0] til_pop_queue,

    // launches, one per column channel
    output wire [          TILE_DIM-1:0] til_launch_valid,
    output wire [TILE_DIM*TILE_BITS-1:0] til_launch_pool,
    output wire [          TILE_DIM-1:0] til_launch_cpool,

    // column pool credits from the outputs
    input wire [        TILE_DIM-1:0] out_ccrd_valid_q,
    input wire [TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q,
    input wire [        TILE_DIM-1:0] out_ccrd_pool_q
);

  localparam integer SHARED_FLITS = POOL_FLITS - QUEUES * POOL_RSV;
  localparam integer RSV_BITS = $clog2(POOL_RSV + 1);
  localparam integer SHARED_BITS = $clog2(SHARED_FLITS + 1);
  localparam integer HEADS = TILE_DIM * QUEUES;

  genvar p, r, j, g;

  // column state, index column*QUEUES + lane, and the pool of each turn decoded
  wire [           TILE_DIM*QUEUES-1:0] lane_busy_q;
  wire [           TILE_DIM*QUEUES-1:0] turn_valid_q;
  wire [ TILE_DIM*QUEUES*TILE_BITS-1:0] turn_pool_q;
  wire [TILE_DIM*QUEUES*QUEUE_BITS-1:0] turn_queue_q;
  wire [  TILE_DIM*QUEUES*TILE_DIM-1:0] turn_mine;
  wire [  TILE_DIM*QUEUES*RSV_BITS-1:0] rsv_credit_q;
  wire [      TILE_DIM*SHARED_BITS-1:0] shared_credit_q;
  wire [           TILE_DIM*QUEUES-1:0] rsv_credit_held;
  wire [                  TILE_DIM-1:0] shared_ready;

  // registered picks
  wire [                  TILE_DIM-1:0] pick_valid_q;
  wire [       TILE_DIM*QUEUE_BITS-1:0] pick_queue_q;
  wire [        TILE_DIM*TILE_BITS-1:0] pick_orow_q;
  wire [          TILE_DIM*QL_BITS-1:0] pick_ql_q;
  wire [                  TILE_DIM-1:0] pick_head_q;
  wire [                  TILE_DIM-1:0] pick_tail_q;
  wire [                  TILE_DIM-1:0] pick_ready;
  wire [                  TILE_DIM-1:0] pool_win;
  wire [                    QUEUES-1:0] eligible        [0:TILE_DIM-1];

  // column arbiter copies of the picks, index column*TILE_DIM + pool
  wire [         TILE_DIM*TILE_DIM-1:0] pick_at_q;
  wire [ TILE_DIM*TILE_DIM*QL_BITS-1:0] pick_lane_q;

  // other heads waiting for the lane of each pool's pick, and the next holder
  wire [                  TILE_DIM-1:0] others_wait;
  wire [         TILE_DIM*TILE_DIM-1:0] next_hot;
  wire [       TILE_DIM*QUEUE_BITS-1:0] next_queue;

  // launches
  wire [                  TILE_DIM-1:0] column_head;
  wire [          TILE_DIM*QL_BITS-1:0] launch_ql;
  wire [                   QL_BITS-1:0] column_ql       [0:TILE_DIM-1];

  generate
    // Each pool sees the heads and row bus of every pool in circular order from its own,
    // and its next holder comes back in that order.
    for (p = 0; p < TILE_DIM; p = p + 1) begin : g_pool
      wire [          TILE_DIM*QUEUES-1:0] head_valid;
      wire [          TILE_DIM*QUEUES-1:0] head_head;
      wire [TILE_DIM*QUEUES*TILE_BITS-1:0] head_orow;
      wire [  TILE_DIM*QUEUES*QL_BITS-1:0] head_ql;
      wire [                 TILE_DIM-1:0] row_valid;
      wire [       TILE_DIM*TILE_BITS-1:0] row_col;
      wire [      TILE_DIM*QUEUE_BITS-1:0] row_vc;
      wire [       TILE_DIM*TILE_BITS-1:0] row_orow;
      wire [      TILE_DIM*CLASS_BITS-1:0] row_class;
      wire [      TILE_DIM*LEVEL_BITS-1:0] row_level;
      wire [                 TILE_DIM-1:0] row_head;
      wire [          TILE_DIM*QUEUES-1:0] mine;
      wire [                 TILE_DIM-1:0] at;
      wire [         TILE_DIM*QL_BITS-1:0] lane;
      wire [                 TILE_DIM-1:0] holder;

      for (r = 0; r < TILE_DIM; r = r + 1) begin : g_order
        localparam integer POOL = (p + r) % TILE_DIM;

        assign head_valid[r*QUEUES+:QUEUES] = til_head_valid[POOL*QUEUES+:QUEUES];
        assign head_head[r*QUEUES+:QUEUES] = til_head_head[POOL*QUEUES+:QUEUES];
        assign head_orow[r*QUEUES*TILE_BITS+:QUEUES*TILE_BITS] =
            til_head_orow[POOL*QUEUES*TILE_BITS+:QUEUES*TILE_BITS];
        assign head_ql[r*QUEUES*QL_BITS+:QUEUES*QL_BITS] =
            til_head_ql[POOL*QUEUES*QL_BITS+:QUEUES*QL_BITS];
        assign row_valid[r] = inp_row_valid_s6[POOL];
        assign row_col[r*TILE_BITS+:TILE_BITS] = inp_row_col_s6[POOL*TILE_BITS+:TILE_BITS];
        assign row_vc[r*QUEUE_BITS+:QUEUE_BITS] = inp_row_vc_s6[POOL*QUEUE_BITS+:QUEUE_BITS];
        assign row_orow[r*TILE_BITS+:TILE_BITS] = inp_row_orow_s6[POOL*TILE_BITS+:TILE_BITS];
        assign row_class[r*CLASS_BITS+:CLASS_BITS] = inp_row_class_s6[POOL*CLASS_BITS+:CLASS_BITS];
        assign row_level[r*LEVEL_BITS+:LEVEL_BITS] = inp_row_level_s6[POOL*LEVEL_BITS+:LEVEL_BITS];
        assign row_head[r] = inp_row_head_s6[POOL];
        assign next_hot[p*TILE_DIM+POOL] = holder[r];
      end

      for (g = 0; g < HEADS; g = g + 1) begin : g_mine
        assign mine[g] = turn_mine[g*TILE_DIM+p];
      end

      for (j = 0; j < TILE_DIM; j = j + 1) begin : g_copy
        assign pick_at_q[j*TILE_DIM+p] = at[j];
        assign pick_lane_q[(j*TILE_DIM+p)*QL_BITS+:QL_BITS] = lane[j*QL_BITS+:QL_BITS];
      end

      rvr_tile_alloc_pool #(
          .TILE_DIM(TILE_DIM),
          .TILE_BITS(TILE_BITS),
          .QUEUES(QUEUES),
          .QUEUE_BITS(QUEUE_BITS),
          .QL_BITS(QL_BITS),
          .CLASS_BITS(CLASS_BITS),
          .LEVEL_BITS(LEVEL_BITS),
          .LEVELS(LEVELS)
      ) u_pool (
          .clk(clk),
          .rst_n(rst_n),
          .cfg_tile_col(cfg_tile_col),
          .til_head_valid(head_valid),
          .til_head_head(head_head),
          .til_head_orow(head_orow),
          .til_head_ql(head_ql),
          .til_head_tail(til_head_tail[p*QUEUES+:QUEUES]),
          .til_second_valid(til_second_valid[p*QUEUES+:QUEUES]),
          .til_second_head(til_second_head[p*QUEUES+:QUEUES]),
          .til_second_tail(til_second_tail[p*QUEUES+:QUEUES]),
          .til_second_orow(til_second_orow[p*QUEUES*TILE_BITS+:QUEUES*TILE_BITS]),
          .til_second_ql(til_second_ql[p*QUEUES*QL_BITS+:QUEUES*QL_BITS]),
          .inp_row_valid_s6(row_valid),
          .inp_row_col_s6(row_col),
          .inp_row_vc_s6(row_vc),
          .inp_row_orow_s6(row_orow),
          .inp_row_class_s6(row_class),
          .inp_row_level_s6(row_level),
          .inp_row_head_s6(row_head),
          .inp_row_tail_s6(inp_row_tail_s6[p]),
          .lane_busy_q(lane_busy_q),
          .turn_valid_q(turn_valid_q),
          .turn_mine(mine),
          .turn_queue_q(turn_queue_q),
          .rsv_held(rsv_credit_held),
          .shared_ready(shared_ready),
          .out_ccrd_valid_q(out_ccrd_valid_q),
          .out_ccrd_ql_q(out_ccrd_ql_q),
          .out_ccrd_pool_q(out_ccrd_pool_q),
          .pick_ready(pick_ready[p]),
          .pool_win(pool_win[p]),
          .eligible(eligible[p]),
          .pick_valid_q(pick_valid_q[p]),
          .pick_queue_q(pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS]),
          .pick_orow_q(pick_orow_q[p*TILE_BITS+:TILE_BITS]),
          .pick_ql_q(pick_ql_q[p*QL_BITS+:QL_BITS]),
          .pick_head_q(pick_head_q[p]),
          .pick_tail_q(pick_tail_q[p]),
          .pick_at_q(at),
          .pick_lane_q(lane),
          .others_wait(others_wait[p]),
          .next_hot(holder),
          .next_queue(next_queue[p*QUEUE_BITS+:QUEUE_BITS])
      );

      assign til_pop_valid[p] = pool_win[p];
      assign til_pop_queue[p*QUEUE_BITS+:QUEUE_BITS] = pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS];
    end
  endgenerate

  rvr_tile_alloc_columns #(
      .TILE_DIM(TILE_DIM),
      .TILE_BITS(TILE_BITS),
      .QUEUES(QUEUES),
      .QUEUE_BITS(QUEUE_BITS),
      .QL_BITS(QL_BITS),
      .POOL_FLITS(POOL_FLITS),
      .POOL_RSV(POOL_RSV)
  ) u_columns (
      .clk(clk),
      .rst_n(rst_n),
      .pick_head_q(pick_head_q),
      .pick_tail_q(pick_tail_q),
      .pick_queue_q(pick_queue_q),
      .pick_at_q(pick_at_q),
      .pick_lane_q(pick_lane_q),
      .others_wait(others_wait),
      .next_hot(next_hot),
      .next_queue(next_queue),
      .out_ccrd_valid_q(out_ccrd_valid_q),
      .out_ccrd_ql_q(out_ccrd_ql_q),
      .out_ccrd_pool_q(out_ccrd_pool_q),
      .pool_win(pool_win),
      .pick_ready(pick_ready),
      .til_launch_valid(til_launch_valid),
      .til_launch_pool(til_launch_pool),
      .til_launch_cpool(til_launch_cpool),
      .til_launch_head(column_head),
      .til_launch_ql(launch_ql),
      .lane_busy_q(lane_busy_q),
      .turn_valid_q(turn_valid_q),
      .turn_pool_q(turn_pool_q),
      .turn_queue_q(turn_queue_q),
      .turn_mine(turn_mine),
      .rsv_credit_q(rsv_credit_q),
      .shared_credit_q(shared_credit_q),
      .rsv_credit_held(rsv_credit_held),
      .shared_ready(shared_ready)
  );

  generate
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_launch
      assign column_ql[j] = launch_ql[j*QL_BITS+:QL_BITS];
    end
  endgenerate

endmodule
