// First check and queue pick of one row pool, with the heads that wait for its pick's lane.
// Every queue offers its head, or the entry behind it while the head is the waiting pick,
// and the checked offers go to the pool's arbiter, whose pick is registered for the
// column arbiters. We see the pools in circular order from our own, so our pool is pool 0
// here and every pool's instance is the same module. The next holder of a lane comes
// out one-hot in that order, and the allocator turns it back into pool numbers.
module rvr_tile_alloc_pool #(
    parameter integer TILE_DIM = 4,
    parameter integer TILE_BITS = 2,
    parameter integer QUEUES = 12,
    parameter integer QUEUE_BITS = 4,
    parameter integer QL_BITS = 4,
    parameter integer CLASS_BITS = 2,
    parameter integer LEVEL_BITS = 2,
    parameter integer LEVELS = 3
) (
    input wire clk,
    input wire rst_n,
    input wire [TILE_BITS-1:0] cfg_tile_col,

    // stored heads of every pool, our own first
    input wire [          TILE_DIM*QUEUES-1:0] til_head_valid,
    input wire [          TILE_DIM*QUEUES-1:0] til_head_head,
    input wire [TILE_DIM*QUEUES*TILE_BITS-1:0] til_head_orow,
    input wire [  TILE_DIM*QUEUES*QL_BITS-1:0] til_head_ql,

    // our own tails and the entries behind our heads
    input wire [          QUEUES-1:0] til_head_tail,
    input wire [          QUEUES-1:0] til_second_valid,
    input wire [          QUEUES-1:0] til_second_head,
    input wire [          QUEUES-1:0] til_second_tail,
    input wire [QUEUES*TILE_BITS-1:0] til_second_orow,
    input wire [  QUEUES*QL_BITS-1:0] til_second_ql,

    // row bus of every pool, our own first
    input wire [           TILE_DIM-1:0] inp_row_valid_s6,
    input wire [ TILE_DIM*TILE_BITS-1:0] inp_row_col_s6,
    input wire [TILE_DIM*QUEUE_BITS-1:0] inp_row_vc_s6,
    input wire [ TILE_DIM*TILE_BITS-1:0] inp_row_orow_s6,
    input wire [TILE_DIM*CLASS_BITS-1:0] inp_row_class_s6,
    input wire [TILE_DIM*LEVEL_BITS-1:0] inp_row_level_s6,
    input wire [           TILE_DIM-1:0] inp_row_head_s6,
    input wire                           inp_row_tail_s6,

    // column state, index column*QUEUES + lane
    input wire [           TILE_DIM*QUEUES-1:0] lane_busy_q,
    input wire [           TILE_DIM*QUEUES-1:0] turn_valid_q,
    input wire [           TILE_DIM*QUEUES-1:0] turn_mine,
    input wire [TILE_DIM*QUEUES*QUEUE_BITS-1:0] turn_queue_q,
    input wire [           TILE_DIM*QUEUES-1:0] rsv_held,
    input wire [                  TILE_DIM-1:0] shared_ready,

    // column pool credits from the outputs
    input wire [        TILE_DIM-1:0] out_ccrd_valid_q,
    input wire [TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q,
    input wire [        TILE_DIM-1:0] out_ccrd_pool_q,

    // second check of our pick
    input wire pick_ready,
    input wire pool_win,

    output wire [QUEUES-1:0] eligible,

    // registered pick, with a copy of its column and lane per column arbiter
    output reg                        pick_valid_q,
    output reg [      QUEUE_BITS-1:0] pick_queue_q,
    output reg [       TILE_BITS-1:0] pick_orow_q,
    output reg [         QL_BITS-1:0] pick_ql_q,
    output reg                        pick_head_q,
    output reg                        pick_tail_q,
    output reg [        TILE_DIM-1:0] pick_at_q,
    output reg [TILE_DIM*QL_BITS-1:0] pick_lane_q,

    // heads waiting for the pick's lane, and the next holder
    output wire                  others_wait,
    output wire [  TILE_DIM-1:0] next_hot,
    output wire [QUEUE_BITS-1:0] next_queue
);

  localparam integer HEADS = TILE_DIM * QUEUES;
  localparam CPOOL_RESERVED = 1'b0;

  genvar p, j, q, g;

  // column state by column
  wire [           QUEUES-1:0] lane_busy     [0:TILE_DIM-1];
  wire [           QUEUES-1:0] turn_valid    [0:TILE_DIM-1];
  wire [           QUEUES-1:0] turn_own_pool [0:TILE_DIM-1];
  wire [QUEUES*QUEUE_BITS-1:0] turn_queue    [0:TILE_DIM-1];
  wire [           QUEUES-1:0] rsv_ready     [0:TILE_DIM-1];

  // row bus flit of each pool
  wire [         TILE_DIM-1:0] row_take;
  wire [ TILE_DIM*QL_BITS-1:0] row_ql;
  wire [  TILE_DIM*QUEUES-1:0] row_hit;
  wire [         TILE_DIM-1:0] row_lands;

  // queue pick
  wire [           QUEUES-1:0] pool_pick;
  wire                         pool_pick_any;
  wire                         pool_load;

  generate
    // A reserved credit that arrives in this cycle counts as held already. We decode
    // the returns here as well as in the column arbiters, so that no path runs from
    // the column wires through two of the allocator's modules.
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_column
      wire return_rsv;

      assign return_rsv = out_ccrd_valid_q[j] && (out_ccrd_pool_q[j] == CPOOL_RESERVED);

      for (q = 0; q < QUEUES; q = q + 1) begin : g_ready
        assign rsv_ready[j][q] = rsv_held[j*QUEUES+q]
            || (return_rsv && (out_ccrd_ql_q[j*QL_BITS+:QL_BITS] == q[QL_BITS-1:0]));
      end

      assign lane_busy[j] = lane_busy_q[j*QUEUES+:QUEUES];
      assign turn_valid[j] = turn_valid_q[j*QUEUES+:QUEUES];
      assign turn_own_pool[j] = turn_mine[j*QUEUES+:QUEUES];
      assign turn_queue[j] = turn_queue_q[j*QUEUES*QUEUE_BITS+:QUEUES*QUEUE_BITS];
    end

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
  endgenerate

  // first check and pick of our own pool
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
  integer                  i;

  assign wait_orow = pick_orow_q;
  assign wait_ql   = pick_ql_q;

  // first check of the row flit
  assign row_orow  = inp_row_orow_s6[0+:TILE_BITS];
  assign row_lane  = row_ql[0+:QL_BITS];
  assign row_queue = inp_row_vc_s6[0+:QUEUE_BITS];

  generate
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
              || (turn_mine[g] && (turn_queue_q[g*QUEUE_BITS+:QUEUE_BITS] == row_queue)));
    end

    for (g = 0; g < TILE_DIM; g = g + 1) begin : g_row_column
      localparam [TILE_BITS-1:0] COLUMN_ID = g;

      assign row_shared_at[g] = (row_orow == COLUMN_ID) && shared_ready[g];
    end
  endgenerate

  assign row_same_lane = pick_valid_q && (row_orow == wait_orow) && (row_lane == wait_ql);
  assign row_credit = (|row_rsv_at) || (|row_shared_at);
  assign row_go = row_credit && (!inp_row_head_s6[0] || (!row_same_lane && (|row_open_at)));
  assign row_hold = row_credit && inp_row_head_s6[0] && row_same_lane && pick_tail_q;

  generate
    // entry offered by each queue
    for (q = 0; q < QUEUES; q = q + 1) begin : g_head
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
      assign behind = pick_valid_q && (pick_queue_q == QUEUE_ID);
      assign open = behind ? (til_head_valid[q] && !til_second_valid[q]) : !til_head_valid[q];
      assign stored_valid = behind ? til_second_valid[q] : til_head_valid[q];
      assign stored_head = behind ? til_second_head[q] : til_head_head[q];
      assign stored_tail = behind ? til_second_tail[q] : til_head_tail[q];
      assign stored_orow = behind ? til_second_orow[q*TILE_BITS+:TILE_BITS]
          : til_head_orow[q*TILE_BITS+:TILE_BITS];
      assign stored_ql = behind ? til_second_ql[q*QL_BITS+:QL_BITS]
          : til_head_ql[q*QL_BITS+:QL_BITS];

      // The waiting pick is assumed to win, because a new pick is loaded only when it
      // does. On its own lane it leaves the lane free exactly when it is a tail that
      // no other head waits behind, because otherwise the lane's turn moves on. That
      // case (hold) takes others_wait, the latest term, in the last gate.
      assign same_lane = pick_valid_q && (stored_orow == wait_orow) && (stored_ql == wait_ql);
      assign turn_own = !turn_valid[stored_orow][stored_ql]
          || (turn_own_pool[stored_orow][stored_ql]
              && (turn_queue[stored_orow][stored_ql*QUEUE_BITS+:QUEUE_BITS] == QUEUE_ID));
      assign credit = rsv_ready[stored_orow][stored_ql] || shared_ready[stored_orow];
      assign row_here = open && row_hit[q];
      assign go = (stored_valid && credit && (!stored_head
                                              || (!same_lane && !lane_busy[stored_orow][stored_ql]
                                                  && turn_own)))
          || (row_here && row_go);
      assign hold = (stored_valid && credit && stored_head && same_lane && pick_tail_q)
          || (row_here && row_hold);
      assign eligible[q] = go || (hold && !others_wait);

      // fields of the offered entry for the pick
      assign head_of[q] = open ? inp_row_head_s6[0] : stored_head;
      assign tail_of[q] = open ? inp_row_tail_s6 : stored_tail;
      assign orow_of[q] = open ? row_orow : stored_orow;
      assign ql_of[q] = open ? row_lane : stored_ql;
    end
  endgenerate

  // queue pick
  rvr_arb #(
      .N(QUEUES)
  ) u_pool_arb (
      .clk(clk),
      .rst_n(rst_n),
      .req(eligible),
      .accept(pool_load),
      .gnt(pool_pick),
      .gnt_any(pool_pick_any)
  );

  always @(*) begin
    pick_queue = {QUEUE_BITS{1'b0}};
    pick_orow = {TILE_BITS{1'b0}};
    pick_ql = {QL_BITS{1'b0}};
    pick_head = 1'b0;
    pick_tail = 1'b0;
    for (i = 0; i < QUEUES; i = i + 1) begin
      pick_queue = pick_queue | ({QUEUE_BITS{pool_pick[i]}} & i[QUEUE_BITS-1:0]);
      pick_orow = pick_orow | ({TILE_BITS{pool_pick[i]}} & orow_of[i]);
      pick_ql = pick_ql | ({QL_BITS{pool_pick[i]}} & ql_of[i]);
      pick_head = pick_head | (pool_pick[i] & head_of[i]);
      pick_tail = pick_tail | (pool_pick[i] & tail_of[i]);
    end
  end

  // A new pick is loaded when the slot is empty or its pick pops this cycle.
  assign pool_load = !pick_valid_q || pool_win;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pick_valid_q <= 1'b0;
      pick_queue_q <= {QUEUE_BITS{1'b0}};
      pick_orow_q <= {TILE_BITS{1'b0}};
      pick_ql_q <= {QL_BITS{1'b0}};
      pick_head_q <= 1'b0;
      pick_tail_q <= 1'b0;
    end else if (pool_load) begin
      pick_valid_q <= pool_pick_any;
      pick_queue_q <= pick_queue;
      pick_orow_q <= pick_orow;
      pick_ql_q <= pick_ql;
      pick_head_q <= pick_head;
      pick_tail_q <= pick_tail;
    end else if (!pick_ready) begin
      pick_valid_q <= 1'b0;
    end
  end

  generate
    // Each column arbiter has its own copy of the pick's column and lane. The load
    // wins over the drop, so a pick loaded in the cycle its predecessor pops keeps
    // its copies.
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_copy
      localparam [TILE_BITS-1:0] COLUMN_ID = j;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pick_at_q[j] <= 1'b0;
          pick_lane_q[j*QL_BITS+:QL_BITS] <= {QL_BITS{1'b0}};
        end else if (pool_load) begin
          pick_at_q[j] <= pool_pick_any && (pick_orow == COLUMN_ID);
          pick_lane_q[j*QL_BITS+:QL_BITS] <= pick_ql;
        end else if (!pick_ready) begin
          pick_at_q[j] <= 1'b0;
        end
      end
    end
  endgenerate

  // Heads waiting for the lane of our pick. They are worked out from the registered
  // pick and the pool heads, beside the arbiters, and the column grant only selects
  // one pool's result. A row flit written to an empty queue is a head that waits too,
  // and its lane match is ANDed in last, once per pool.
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
  reg     [         QUEUE_BITS-1:0] holder_queue;
  integer                           b;
  integer                           c;

  assign own_queue = pick_queue_q;

  generate
    for (q = 0; q < HEADS; q = q + 1) begin : g_wait_head
      localparam integer HEAD_POOL = q / QUEUES;
      localparam integer HEAD_QUEUE_INT = q % QUEUES;
      localparam [QUEUE_BITS-1:0] HEAD_QUEUE = HEAD_QUEUE_INT[QUEUE_BITS-1:0];
      wire own;

      assign own = (HEAD_POOL == 0) && (own_queue == HEAD_QUEUE);
      assign stored_waiting[q] = !own && til_head_valid[q] && til_head_head[q]
          && (til_head_orow[q*TILE_BITS+:TILE_BITS] == pick_orow_q)
          && (til_head_ql[q*QL_BITS+:QL_BITS] == pick_ql_q);
      assign row_landing[q] = !own && !til_head_valid[q] && row_hit[q];
      assign waiting[q] = stored_waiting[q] || (row_landing[q] && row_match[HEAD_POOL]);
      if (HEAD_POOL > 0) begin : g_later_pool
        assign after[q] = 1'b1;
      end else if (HEAD_QUEUE_INT > 0) begin : g_own_pool
        assign after[q] = own_queue < HEAD_QUEUE;
      end else begin : g_earlier
        assign after[q] = 1'b0;
      end
    end

    // The row flit hits one queue at most, so it is the pick's own queue exactly
    // when its VC is.
    for (g = 0; g < TILE_DIM; g = g + 1) begin : g_row_match
      assign row_match[g] = inp_row_head_s6[g]
          && (inp_row_orow_s6[g*TILE_BITS+:TILE_BITS] == pick_orow_q)
          && (row_ql[g*QL_BITS+:QL_BITS] == pick_ql_q);
      if (g == 0) begin : g_own
        assign row_waits[g] = row_lands[g] && row_match[g]
            && (inp_row_vc_s6[g*QUEUE_BITS+:QUEUE_BITS] != own_queue);
      end else begin : g_other
        assign row_waits[g] = row_lands[g] && row_match[g];
      end
    end
  endgenerate

  assign upper = waiting & after;

  generate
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
  endgenerate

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
    holder_queue = {QUEUE_BITS{1'b0}};
    for (c = 0; c < TILE_DIM; c = c + 1) begin
      holder_queue = holder_queue | ({QUEUE_BITS{group_pick[c]}}
          & (use_upper ? group_upper_queue[c*QUEUE_BITS+:QUEUE_BITS]
             : group_queue[c*QUEUE_BITS+:QUEUE_BITS]));
    end
  end

  assign others_wait = (|stored_waiting) || (|row_waits);
  assign next_hot = group_pick;
  assign next_queue = holder_queue;

endmodule
