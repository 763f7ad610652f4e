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
// second check of a column reads only that column's lanes.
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
  localparam [RSV_BITS-1:0] RSV_FULL = POOL_RSV[RSV_BITS-1:0];
  localparam [SHARED_BITS-1:0] SHARED_FULL = SHARED_FLITS[SHARED_BITS-1:0];
  localparam CPOOL_RESERVED = 1'b0;
  localparam CPOOL_SHARED = 1'b1;

  genvar p, j, q, g;

  // column state: lane per (class, level) and column pool credits
  reg  [         TILE_DIM*QUEUES-1:0] lane_busy_q;
  wire [                  QUEUES-1:0] lane_busy       [0:TILE_DIM-1];
  reg  [TILE_DIM*QUEUES*RSV_BITS-1:0] rsv_credit_q;
  reg  [    TILE_DIM*SHARED_BITS-1:0] shared_credit_q;
  wire [                  QUEUES-1:0] rsv_ready       [0:TILE_DIM-1];
  wire [                  QUEUES-1:0] rsv_arrive      [0:TILE_DIM-1];
  wire [                  QUEUES-1:0] rsv_held        [0:TILE_DIM-1];
  wire [                TILE_DIM-1:0] rsv_return;
  wire [                TILE_DIM-1:0] shared_ready;

  // lane turns: holder pool and queue per (column channel, class-level)
  localparam integer HEADS = TILE_DIM * QUEUES;
  reg  [           TILE_DIM*QUEUES-1:0] turn_valid_q;
  reg  [ TILE_DIM*QUEUES*TILE_BITS-1:0] turn_pool_q;
  reg  [TILE_DIM*QUEUES*QUEUE_BITS-1:0] turn_queue_q;
  wire [                    QUEUES-1:0] turn_valid        [0:TILE_DIM-1];
  wire [          QUEUES*TILE_BITS-1:0] turn_pool         [0:TILE_DIM-1];
  wire [         QUEUES*QUEUE_BITS-1:0] turn_queue        [0:TILE_DIM-1];

  // other heads waiting for the lane of each pool's pick, and the next holder
  wire [                  TILE_DIM-1:0] others_wait;
  wire [        TILE_DIM*TILE_BITS-1:0] next_pool;
  wire [       TILE_DIM*QUEUE_BITS-1:0] next_queue;

  // row bus flit of each pool
  wire [                  TILE_DIM-1:0] row_take;
  wire [          TILE_DIM*QL_BITS-1:0] row_ql;
  wire [           TILE_DIM*QUEUES-1:0] row_hit;
  wire [                  TILE_DIM-1:0] row_lands;

  // queue pick of every pool
  wire [                    QUEUES-1:0] eligible          [0:TILE_DIM-1];
  wire [                    QUEUES-1:0] pool_pick         [0:TILE_DIM-1];
  wire [                  TILE_DIM-1:0] pool_pick_any;
  wire [                  TILE_DIM-1:0] pool_load;

  // registered picks
  reg  [                  TILE_DIM-1:0] pick_valid_q;
  reg  [       TILE_DIM*QUEUE_BITS-1:0] pick_queue_q;
  reg  [        TILE_DIM*TILE_BITS-1:0] pick_orow_q;
  reg  [          TILE_DIM*QL_BITS-1:0] pick_ql_q;
  reg  [                  TILE_DIM-1:0] pick_head_q;
  reg  [                  TILE_DIM-1:0] pick_tail_q;
  wire [                  TILE_DIM-1:0] pick_ready;
  wire [                  TILE_DIM-1:0] pool_win;

  // column arbiter copies of the picks, index column*TILE_DIM + pool
  reg  [         TILE_DIM*TILE_DIM-1:0] pick_at_q;
  reg  [ TILE_DIM*TILE_DIM*QL_BITS-1:0] pick_lane_q;

  // column choice
  wire [                  TILE_DIM-1:0] column_req        [0:TILE_DIM-1];
  wire [                  TILE_DIM-1:0] column_gnt        [0:TILE_DIM-1];
  wire [                  TILE_DIM-1:0] column_any;
  wire [                   QL_BITS-1:0] column_ql         [0:TILE_DIM-1];
  wire [                  TILE_DIM-1:0] column_head;
  wire [                  TILE_DIM-1:0] column_tail;
  wire [                  TILE_DIM-1:0] column_next_valid;
  wire [                 TILE_BITS-1:0] column_next_pool  [0:TILE_DIM-1];
  wire [                QUEUE_BITS-1:0] column_next_queue [0:TILE_DIM-1];

  generate
    // The column match and the lane of the row flit are worked out here from the row
    // bus rather than taken from the pool, whose write enable drives its whole write
    // side and is too slow for the pick.
    for (p = 0; p < TILE_DIM; p = p + 1) begin : g_row
      localparam [QL_BITS-1:0] LEVEL_COUNT = LEVELS[QL_BITS-1:0];
      wire [ QUEUES-1:0] vc_hot;
      reg  [QL_BITS-1:0] class_wide;
      reg  [QL_BITS-1:0] level_wide;

      assign row_take[p] = inp_row_valid_s6[p]
          && (inp_row_col_s6[p*TILE_BITS+:TILE_BITS] == cfg_tile_col);

      // (class, level) to lane, class*LEVELS + level
      always @(*) begin
        class_wide = {QL_BITS{1'b0}};
        class_wide[CLASS_BITS-1:0] = inp_row_class_s6[p*CLASS_BITS+:CLASS_BITS];
        level_wide = {QL_BITS{1'b0}};
        level_wide[LEVEL_BITS-1:0] = inp_row_level_s6[p*LEVEL_BITS+:LEVEL_BITS];
      end

      assign row_ql[p*QL_BITS+:QL_BITS] = class_wide * LEVEL_COUNT + level_wide;

      for (q = 0; q < QUEUES; q = q + 1) begin : g_hit
        localparam [QUEUE_BITS-1:0] QUEUE_ID = q;

        assign vc_hot[q] = (inp_row_vc_s6[p*QUEUE_BITS+:QUEUE_BITS] == QUEUE_ID);
        assign row_hit[p*QUEUES+q] = row_take[p] && vc_hot[q];
      end

      // written to an empty queue, where it is the head
      assign row_lands[p] = row_take[p] && (|(vc_hot & ~til_head_valid[p*QUEUES+:QUEUES]));
    end

    for (p = 0; p < TILE_DIM; p = p + 1) begin : g_pool
      localparam [TILE_BITS-1:0] POOL_ID = p;
      wire    [ TILE_BITS-1:0] orow_of       [0:QUEUES-1];
      wire    [   QL_BITS-1:0] ql_of         [0:QUEUES-1];
      wire    [    QUEUES-1:0] head_of;
      wire    [    QUEUES-1:0] tail_of;
      wire    [ TILE_BITS-1:0] wait_orow;
      wire    [   QL_BITS-1:0] wait_ql;
      wire    [ TILE_BITS-1:0] row_orow;
      wire    [   QL_BITS-1:0] row_lane;
      wire    [QUEUE_BITS-1:0] row_queue;
      wire    [     HEADS-1:0] row_rsv_at;
      wire    [     HEADS-1:0] row_open_at;
      wire    [  TILE_DIM-1:0] row_shared_at;
      wire                     row_same_lane;
      wire                     row_credit;
      wire                     row_go;
      wire                     row_hold;
      reg     [QUEUE_BITS-1:0] pick_queue;
      reg     [ TILE_BITS-1:0] pick_orow;
      reg     [   QL_BITS-1:0] pick_ql;
      reg                      pick_head;
      reg                      pick_tail;
      integer                  k;

      assign wait_orow = pick_orow_q[p*TILE_BITS+:TILE_BITS];
      assign wait_ql   = pick_ql_q[p*QL_BITS+:QL_BITS];

      // first check of the row flit, once per pool
      assign row_orow  = inp_row_orow_s6[p*TILE_BITS+:TILE_BITS];
      assign row_lane  = row_ql[p*QL_BITS+:QL_BITS];
      assign row_queue = inp_row_vc_s6[p*QUEUE_BITS+:QUEUE_BITS];

      for (g = 0; g < HEADS; g = g + 1) begin : g_row_lane
        localparam integer COLUMN = g / QUEUES;
        localparam integer LANE = g % QUEUES;
        localparam [TILE_BITS-1:0] COLUMN_ID = COLUMN[TILE_BITS-1:0];
        localparam [QL_BITS-1:0] LANE_ID = LANE[QL_BITS-1:0];
        wire at;

        assign at = (row_orow == COLUMN_ID) && (row_lane == LANE_ID);
        assign row_rsv_at[g] = at && rsv_ready[COLUMN][LANE];
        assign row_open_at[g] = at && !lane_busy_q[g]
            && (!turn_valid_q[g]
                || ((turn_pool_q[g*TILE_BITS+:TILE_BITS] == POOL_ID)
                    && (turn_queue_q[g*QUEUE_BITS+:QUEUE_BITS] == row_queue)));
      end

      for (g = 0; g < TILE_DIM; g = g + 1) begin : g_row_column
        localparam [TILE_BITS-1:0] COLUMN_ID = g;

        assign row_shared_at[g] = (row_orow == COLUMN_ID) && shared_ready[g];
      end

      assign row_same_lane = pick_valid_q[p] && (row_orow == wait_orow) && (row_lane == wait_ql);
      assign row_credit = (|row_rsv_at) || (|row_shared_at);
      assign row_go = row_credit && (!inp_row_head_s6[p] || (!row_same_lane && (|row_open_at)));
      assign row_hold = row_credit && inp_row_head_s6[p] && row_same_lane && pick_tail_q[p];

      // entry offered by each queue
      for (q = 0; q < QUEUES; q = q + 1) begin : g_head
        localparam integer IDX = p * QUEUES + q;
        localparam [QUEUE_BITS-1:0] QUEUE_ID = q;
        wire behind;
        wire open;
        wire stored_valid;
        wire stored_head;
        wire stored_tail;
        wire [TILE_BITS-1:0] stored_orow;
        wire [QL_BITS-1:0] stored_ql;
        wire same_lane;
        wire turn_own;
        wire credit;
        wire row_here;
        wire go;
        wire hold;

        // The offered entry is stored, or it is the row flit when that is written to
        // the place of the offered entry (an empty queue, or behind a lone head).
        assign behind = pick_valid_q[p] && (pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS] == QUEUE_ID);
        assign open = behind ? (til_head_valid[IDX] && !til_second_valid[IDX]) : !til_head_valid[IDX];
        assign stored_valid = behind ? til_second_valid[IDX] : til_head_valid[IDX];
        assign stored_head = behind ? til_second_head[IDX] : til_head_head[IDX];
        assign stored_tail = behind ? til_second_tail[IDX] : til_head_tail[IDX];
        assign stored_orow = behind ? til_second_orow[IDX*TILE_BITS+:TILE_BITS]
            : til_head_orow[IDX*TILE_BITS+:TILE_BITS];
        assign stored_ql = behind ? til_second_ql[IDX*QL_BITS+:QL_BITS]
            : til_head_ql[IDX*QL_BITS+:QL_BITS];

        // The waiting pick is assumed to win, because a new pick is loaded only when it
        // does. On its own lane it leaves the lane free exactly when it is a tail that
        // no other head waits behind, because otherwise the lane's turn moves on. That
        // case (hold) takes others_wait, the latest term, in the last gate.
        assign same_lane = pick_valid_q[p] && (stored_orow == wait_orow) && (stored_ql == wait_ql);
        assign turn_own = !turn_valid[stored_orow][stored_ql]
            || ((turn_pool[stored_orow][stored_ql*TILE_BITS+:TILE_BITS] == POOL_ID)
                && (turn_queue[stored_orow][stored_ql*QUEUE_BITS+:QUEUE_BITS] == QUEUE_ID));
        assign credit = rsv_ready[stored_orow][stored_ql] || shared_ready[stored_orow];
        assign row_here = open && row_hit[IDX];
        assign go = (stored_valid && credit && (!stored_head
                                                || (!same_lane && !lane_busy[stored_orow][stored_ql]
                                                    && turn_own)))
            || (row_here && row_go);
        assign hold = (stored_valid && credit && stored_head && same_lane && pick_tail_q[p])
            || (row_here && row_hold);
        assign eligible[p][q] = go || (hold && !others_wait[p]);

        // fields of the offered entry for the pick
        assign head_of[q] = open ? inp_row_head_s6[p] : stored_head;
        assign tail_of[q] = open ? inp_row_tail_s6[p] : stored_tail;
        assign orow_of[q] = open ? row_orow : stored_orow;
        assign ql_of[q] = open ? row_lane : stored_ql;
      end

      // queue pick
      rvr_arb #(
          .N(QUEUES)
      ) u_pool_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(eligible[p]),
          .accept(pool_load[p]),
          .gnt(pool_pick[p]),
          .gnt_any(pool_pick_any[p])
      );

      always @(*) begin
        pick_queue = {QUEUE_BITS{1'b0}};
        pick_orow = {TILE_BITS{1'b0}};
        pick_ql = {QL_BITS{1'b0}};
        pick_head = 1'b0;
        pick_tail = 1'b0;
        for (k = 0; k < QUEUES; k = k + 1) begin
          pick_queue = pick_queue | ({QUEUE_BITS{pool_pick[p][k]}} & k[QUEUE_BITS-1:0]);
          pick_orow = pick_orow | ({TILE_BITS{pool_pick[p][k]}} & orow_of[k]);
          pick_ql = pick_ql | ({QL_BITS{pool_pick[p][k]}} & ql_of[k]);
          pick_head = pick_head | (pool_pick[p][k] & head_of[k]);
          pick_tail = pick_tail | (pool_pick[p][k] & tail_of[k]);
        end
      end

      // A new pick is loaded when the slot is empty or its pick pops this cycle.
      assign pool_load[p] = !pick_valid_q[p] || pool_win[p];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_valid_q[p] <= 1'b0;
          pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS] <= {QUEUE_BITS{1'b0}};
          pick_orow_q[p*TILE_BITS+:TILE_BITS] <= {TILE_BITS{1'b0}};
          pick_ql_q[p*QL_BITS+:QL_BITS] <= {QL_BITS{1'b0}};
          pick_head_q[p] <= 1'b0;
          pick_tail_q[p] <= 1'b0;
        end else if (pool_load[p]) begin
          pick_valid_q[p] <= pool_pick_any[p];
          pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS] <= pick_queue;
          pick_orow_q[p*TILE_BITS+:TILE_BITS] <= pick_orow;
          pick_ql_q[p*QL_BITS+:QL_BITS] <= pick_ql;
          pick_head_q[p] <= pick_head;
          pick_tail_q[p] <= pick_tail;
        end else if (!pick_ready[p]) begin
          pick_valid_q[p] <= 1'b0;
        end
      end

      // Each column arbiter has its own copy of the pick's column and lane. The load
      // wins over the drop, so a pick loaded in the cycle its predecessor pops keeps
      // its copies.
      for (j = 0; j < TILE_DIM; j = j + 1) begin : g_copy
        localparam integer COPY = j * TILE_DIM + p;
        localparam [TILE_BITS-1:0] COLUMN_ID = j;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pick_at_q[COPY] <= 1'b0;
            pick_lane_q[COPY*QL_BITS+:QL_BITS] <= {QL_BITS{1'b0}};
          end else if (pool_load[p]) begin
            pick_at_q[COPY] <= pool_pick_any[p] && (pick_orow == COLUMN_ID);
            pick_lane_q[COPY*QL_BITS+:QL_BITS] <= pick_ql;
          end else if (!pick_ready[p]) begin
            pick_at_q[COPY] <= 1'b0;
          end
        end
      end
    end

    // Heads waiting for the lane of each pool's pick. They are worked out from the
    // registered pick and the pool heads, beside the arbiters, and the column grant
    // only selects one pool's result. A row flit written to an empty queue is a head
    // that waits too, and its lane match is ANDed in last, once per pool.
    for (p = 0; p < TILE_DIM; p = p + 1) begin : g_waiters
      wire    [         QUEUE_BITS-1:0] own_queue;
      wire    [              HEADS-1:0] stored_waiting;
      wire    [              HEADS-1:0] row_landing;
      wire    [           TILE_DIM-1:0] row_match;
      wire    [           TILE_DIM-1:0] row_waits;
      wire    [              HEADS-1:0] waiting;
      wire    [              HEADS-1:0] after;
      wire    [              HEADS-1:0] upper;
      wire    [           TILE_DIM-1:0] group_any;
      wire    [           TILE_DIM-1:0] group_upper_any;
      wire    [TILE_DIM*QUEUE_BITS-1:0] group_queue;
      wire    [TILE_DIM*QUEUE_BITS-1:0] group_upper_queue;
      reg     [           TILE_DIM-1:0] any_below;
      reg     [           TILE_DIM-1:0] upper_below;
      wire                              use_upper;
      wire    [           TILE_DIM-1:0] group_pick;
      reg     [          TILE_BITS-1:0] holder_pool;
      reg     [         QUEUE_BITS-1:0] holder_queue;
      integer                           b;
      integer                           c;

      assign own_queue = pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS];

      for (q = 0; q < HEADS; q = q + 1) begin : g_head
        localparam integer HEAD_POOL = q / QUEUES;
        localparam integer HEAD_QUEUE_INT = q % QUEUES;
        localparam [QUEUE_BITS-1:0] HEAD_QUEUE = HEAD_QUEUE_INT[QUEUE_BITS-1:0];
        wire own;

        assign own = (HEAD_POOL == p) && (own_queue == HEAD_QUEUE);
        assign stored_waiting[q] = !own && til_head_valid[q] && til_head_head[q]
            && (til_head_orow[q*TILE_BITS+:TILE_BITS] == pick_orow_q[p*TILE_BITS+:TILE_BITS])
            && (til_head_ql[q*QL_BITS+:QL_BITS] == pick_ql_q[p*QL_BITS+:QL_BITS]);
        assign row_landing[q] = !own && !til_head_valid[q] && row_hit[q];
        assign waiting[q] = stored_waiting[q] || (row_landing[q] && row_match[HEAD_POOL]);
        if (HEAD_POOL > p) begin : g_later_pool
          assign after[q] = 1'b1;
        end else if ((HEAD_POOL == p) && (HEAD_QUEUE_INT > 0)) begin : g_own_pool
          assign after[q] = own_queue < HEAD_QUEUE;
        end else begin : g_earlier
          assign after[q] = 1'b0;
        end
      end

      // The row flit hits one queue at most, so it is the pick's own queue exactly
      // when its VC is.
      for (g = 0; g < TILE_DIM; g = g + 1) begin : g_row_match
        assign row_match[g] = inp_row_head_s6[g]
            && (inp_row_orow_s6[g*TILE_BITS+:TILE_BITS] == pick_orow_q[p*TILE_BITS+:TILE_BITS])
            && (row_ql[g*QL_BITS+:QL_BITS] == pick_ql_q[p*QL_BITS+:QL_BITS]);
        if (g == p) begin : g_own
          assign row_waits[g] = row_lands[g] && row_match[g]
              && (inp_row_vc_s6[g*QUEUE_BITS+:QUEUE_BITS] != own_queue);
        end else begin : g_other
          assign row_waits[g] = row_lands[g] && row_match[g];
        end
      end

      assign upper = waiting & after;

      // First waiting queue of each pool, among all and among those after the pick's
      // own queue. The select is split by pool to keep the priority chains short.
      for (g = 0; g < TILE_DIM; g = g + 1) begin : g_group
        wire    [    QUEUES-1:0] all_bits;
        wire    [    QUEUES-1:0] upper_bits;
        reg     [    QUEUES-1:0] all_below;
        reg     [    QUEUES-1:0] upper_bits_below;
        reg     [QUEUE_BITS-1:0] all_first;
        reg     [QUEUE_BITS-1:0] upper_first;
        integer                  k;

        assign all_bits   = waiting[g*QUEUES+:QUEUES];
        assign upper_bits = upper[g*QUEUES+:QUEUES];

        always @(*) begin
          all_below[0] = 1'b0;
          upper_bits_below[0] = 1'b0;
          for (k = 1; k < QUEUES; k = k + 1) begin
            all_below[k] = all_below[k-1] | all_bits[k-1];
            upper_bits_below[k] = upper_bits_below[k-1] | upper_bits[k-1];
          end
          all_first   = {QUEUE_BITS{1'b0}};
          upper_first = {QUEUE_BITS{1'b0}};
          for (k = 0; k < QUEUES; k = k + 1) begin
            all_first = all_first | ({QUEUE_BITS{all_bits[k] & ~all_below[k]}} & k[QUEUE_BITS-1:0]);
            upper_first = upper_first
                | ({QUEUE_BITS{upper_bits[k] & ~upper_bits_below[k]}} & k[QUEUE_BITS-1:0]);
          end
        end

        assign group_any[g] = |all_bits;
        assign group_upper_any[g] = |upper_bits;
        assign group_queue[g*QUEUE_BITS+:QUEUE_BITS] = all_first;
        assign group_upper_queue[g*QUEUE_BITS+:QUEUE_BITS] = upper_first;
      end

      // first pool going round from the pick's own queue
      always @(*) begin
        any_below[0]   = 1'b0;
        upper_below[0] = 1'b0;
        for (b = 1; b < TILE_DIM; b = b + 1) begin
          any_below[b]   = any_below[b-1] | group_any[b-1];
          upper_below[b] = upper_below[b-1] | group_upper_any[b-1];
        end
      end

      assign use_upper  = |group_upper_any;
      assign group_pick = use_upper ? (group_upper_any & ~upper_below) : (group_any & ~any_below);

      always @(*) begin
        holder_pool  = {TILE_BITS{1'b0}};
        holder_queue = {QUEUE_BITS{1'b0}};
        for (c = 0; c < TILE_DIM; c = c + 1) begin
          holder_pool = holder_pool | ({TILE_BITS{group_pick[c]}} & c[TILE_BITS-1:0]);
          holder_queue = holder_queue | ({QUEUE_BITS{group_pick[c]}}
              & (use_upper ? group_upper_queue[c*QUEUE_BITS+:QUEUE_BITS]
                 : group_queue[c*QUEUE_BITS+:QUEUE_BITS]));
        end
      end

      assign others_wait[p] = (|stored_waiting) || (|row_waits);
      assign next_pool[p*TILE_BITS+:TILE_BITS] = holder_pool;
      assign next_queue[p*QUEUE_BITS+:QUEUE_BITS] = holder_queue;
    end

    // column pick
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_column
      reg     [ TILE_BITS-1:0] pool_index;
      reg     [   QL_BITS-1:0] ql;
      reg                      head;
      reg                      tail;
      reg                      cpool;
      reg                      next_valid;
      reg     [ TILE_BITS-1:0] next_holder_pool;
      reg     [QUEUE_BITS-1:0] next_holder_queue;
      integer                  k;

      wire    [  TILE_DIM-1:0] pick_cpool;

      // second check of each pool's pick, from this column's copy
      for (p = 0; p < TILE_DIM; p = p + 1) begin : g_req
        localparam [TILE_BITS-1:0] POOL_ID = p;
        localparam integer COPY = j * TILE_DIM + p;
        wire [QL_BITS-1:0] lane;
        wire               lane_ok;
        wire               turn_own;
        wire               arrives;

        assign lane = pick_lane_q[COPY*QL_BITS+:QL_BITS];
        assign turn_own = !turn_valid[j][lane]
            || ((turn_pool[j][lane*TILE_BITS+:TILE_BITS] == POOL_ID)
                && (turn_queue[j][lane*QUEUE_BITS+:QUEUE_BITS] == pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS]));
        assign lane_ok = pick_at_q[COPY] && (!pick_head_q[p] || (!lane_busy[j][lane] && turn_own));

        // The credit arriving from the output comes across the column wires, so it is
        // compared with the copy's lane on its own and joins the request last.
        assign arrives = rsv_return[j] && (out_ccrd_ql_q[j*QL_BITS+:QL_BITS] == lane);
        assign column_req[j][p] = (lane_ok && (rsv_held[j][lane] || shared_ready[j]))
            || (lane_ok && arrives);
        assign pick_cpool[p] = (rsv_held[j][lane] || arrives) ? CPOOL_RESERVED : CPOOL_SHARED;
      end

      // Every grant is taken, so the arbiter's pointer moves on each grant.
      rvr_arb #(
          .N(TILE_DIM)
      ) u_column_arb (
          .clk(clk),
          .rst_n(rst_n),
          .req(column_req[j]),
          .accept(1'b1),
          .gnt(column_gnt[j]),
          .gnt_any(column_any[j])
      );

      always @(*) begin
        pool_index = {TILE_BITS{1'b0}};
        ql = {QL_BITS{1'b0}};
        head = 1'b0;
        tail = 1'b0;
        cpool = 1'b0;
        next_valid = 1'b0;
        next_holder_pool = {TILE_BITS{1'b0}};
        next_holder_queue = {QUEUE_BITS{1'b0}};
        for (k = 0; k < TILE_DIM; k = k + 1) begin
          pool_index = pool_index | ({TILE_BITS{column_gnt[j][k]}} & k[TILE_BITS-1:0]);
          next_valid = next_valid | (column_gnt[j][k] & others_wait[k]);
          next_holder_pool = next_holder_pool
              | ({TILE_BITS{column_gnt[j][k]}} & next_pool[k*TILE_BITS+:TILE_BITS]);
          next_holder_queue = next_holder_queue
              | ({QUEUE_BITS{column_gnt[j][k]}} & next_queue[k*QUEUE_BITS+:QUEUE_BITS]);
          ql = ql | ({QL_BITS{column_gnt[j][k]}} & pick_lane_q[(j*TILE_DIM+k)*QL_BITS+:QL_BITS]);
          head = head | (column_gnt[j][k] & pick_head_q[k]);
          tail = tail | (column_gnt[j][k] & pick_tail_q[k]);
          cpool = cpool | (column_gnt[j][k] & pick_cpool[k]);
        end
      end

      assign column_ql[j] = ql;
      assign column_head[j] = head;
      assign column_tail[j] = tail;
      assign column_next_valid[j] = next_valid;
      assign column_next_pool[j] = next_holder_pool;
      assign column_next_queue[j] = next_holder_queue;
      assign til_launch_valid[j] = column_any[j];
      assign til_launch_pool[j*TILE_BITS+:TILE_BITS] = pool_index;
      assign til_launch_cpool[j] = cpool;
    end

    // pops
    for (p = 0; p < TILE_DIM; p = p + 1) begin : g_pop
      reg     [TILE_DIM-1:0] won;
      reg     [TILE_DIM-1:0] asked;
      integer                k;

      always @(*) begin
        won   = {TILE_DIM{1'b0}};
        asked = {TILE_DIM{1'b0}};
        for (k = 0; k < TILE_DIM; k = k + 1) begin
          won[k]   = column_gnt[k][p];
          asked[k] = column_req[k][p];
        end
      end

      assign pool_win[p] = |won;
      assign pick_ready[p] = |asked;
      assign til_pop_valid[p] = pool_win[p];
      assign til_pop_queue[p*QUEUE_BITS+:QUEUE_BITS] = pick_queue_q[p*QUEUE_BITS+:QUEUE_BITS];
    end

    // lane and credit state per column channel
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_state
      wire    [QL_BITS-1:0] return_ql;
      wire                  return_rsv;
      wire                  return_shared;
      wire                  take_rsv;
      wire                  take_shared;
      wire    [ QUEUES-1:0] lane_mask;
      integer               k;

      assign return_ql = out_ccrd_ql_q[j*QL_BITS+:QL_BITS];
      assign return_rsv = out_ccrd_valid_q[j] && (out_ccrd_pool_q[j] == CPOOL_RESERVED);
      assign rsv_return[j] = return_rsv;
      assign return_shared = out_ccrd_valid_q[j] && (out_ccrd_pool_q[j] == CPOOL_SHARED);
      assign take_rsv = column_any[j] && (til_launch_cpool[j] == CPOOL_RESERVED);
      assign take_shared = column_any[j] && (til_launch_cpool[j] == CPOOL_SHARED);

      // A reserved credit that arrives in this cycle is held already, which takes one
      // cycle off the column credit loop.
      for (q = 0; q < QUEUES; q = q + 1) begin : g_ready
        assign rsv_arrive[j][q] = return_rsv && (return_ql == q[QL_BITS-1:0]);
        assign rsv_held[j][q] = (rsv_credit_q[(j*QUEUES+q)*RSV_BITS+:RSV_BITS] != {RSV_BITS{1'b0}});
        assign rsv_ready[j][q] = rsv_held[j][q] || rsv_arrive[j][q];
      end
      assign shared_ready[j] = (shared_credit_q[j*SHARED_BITS+:SHARED_BITS] != {SHARED_BITS{1'b0}});

      assign lane_busy[j] = lane_busy_q[j*QUEUES+:QUEUES];
      assign turn_valid[j] = turn_valid_q[j*QUEUES+:QUEUES];
      assign turn_pool[j] = turn_pool_q[j*QUEUES*TILE_BITS+:QUEUES*TILE_BITS];
      assign turn_queue[j] = turn_queue_q[j*QUEUES*QUEUE_BITS+:QUEUES*QUEUE_BITS];
      assign lane_mask = {{(QUEUES - 1) {1'b0}}, 1'b1} << column_ql[j];

      // A tail hands the lane's turn to the next waiting head, and the holder's
      // header clears it. A one-flit packet does both, and the new turn is kept.
      for (q = 0; q < QUEUES; q = q + 1) begin : g_turn
        localparam integer LANE = j * QUEUES + q;
        wire launched;

        assign launched = column_any[j] && (column_ql[j] == q[QL_BITS-1:0]);

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            turn_valid_q[LANE] <= 1'b0;
            turn_pool_q[LANE*TILE_BITS+:TILE_BITS] <= {TILE_BITS{1'b0}};
            turn_queue_q[LANE*QUEUE_BITS+:QUEUE_BITS] <= {QUEUE_BITS{1'b0}};
          end else if (launched && column_tail[j]) begin
            turn_valid_q[LANE] <= column_next_valid[j];
            turn_pool_q[LANE*TILE_BITS+:TILE_BITS] <= column_next_pool[j];
            turn_queue_q[LANE*QUEUE_BITS+:QUEUE_BITS] <= column_next_queue[j];
          end else if (launched && column_head[j]) begin
            turn_valid_q[LANE] <= 1'b0;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          lane_busy_q[j*QUEUES+:QUEUES] <= {QUEUES{1'b0}};
        end else if (column_any[j]) begin
          if (column_tail[j]) begin
            lane_busy_q[j*QUEUES+:QUEUES] <= lane_busy[j] & ~lane_mask;
          end else if (column_head[j]) begin
            lane_busy_q[j*QUEUES+:QUEUES] <= lane_busy[j] | lane_mask;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          for (k = 0; k < QUEUES; k = k + 1) begin
            rsv_credit_q[(j*QUEUES+k)*RSV_BITS+:RSV_BITS] <= RSV_FULL;
          end
          shared_credit_q[j*SHARED_BITS+:SHARED_BITS] <= SHARED_FULL;
        end else begin
          for (k = 0; k < QUEUES; k = k + 1) begin
            rsv_credit_q[(j*QUEUES+k)*RSV_BITS+:RSV_BITS] <= rsv_credit_q[(j*QUEUES+k)*RSV_BITS+:RSV_BITS]
                + {{(RSV_BITS - 1) {1'b0}}, (return_rsv && (return_ql == k[QL_BITS-1:0]))}
                - {{(RSV_BITS - 1) {1'b0}}, (take_rsv && (column_ql[j] == k[QL_BITS-1:0]))};
          end
          shared_credit_q[j*SHARED_BITS+:SHARED_BITS] <= shared_credit_q[j*SHARED_BITS+:SHARED_BITS]
              + {{(SHARED_BITS - 1) {1'b0}}, return_shared}
              - {{(SHARED_BITS - 1) {1'b0}}, take_shared};
        end
      end
    end
  endgenerate

endmodule
