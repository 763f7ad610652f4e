// Second check and grant of the column channels, with their lanes, turns and credits.
// Each column checks every registered pool pick against its own lane, turn and credit
// state, from its own copy of the pick's column and lane, and grants one of them. The
// winners pop, and the launches update the lanes, the turns and the column credits.
module rvr_tile_alloc_columns #(
    parameter integer TILE_DIM = 4,
    parameter integer TILE_BITS = 2,
    parameter integer QUEUES = 12,
    parameter integer QUEUE_BITS = 4,
    parameter integer QL_BITS = 4,
    parameter integer POOL_FLITS = 64,
    parameter integer POOL_RSV = 5
) (
    input wire clk,
    input wire rst_n,

    // registered picks, and the copies of each column, index column*TILE_DIM + pool
    input wire [                 TILE_DIM-1:0] pick_head_q,
    input wire [                 TILE_DIM-1:0] pick_tail_q,
    input wire [      TILE_DIM*QUEUE_BITS-1:0] pick_queue_q,
    input wire [        TILE_DIM*TILE_DIM-1:0] pick_at_q,
    input wire [TILE_DIM*TILE_DIM*QL_BITS-1:0] pick_lane_q,

    // heads waiting for each pick's lane, and the next holder, index pool*TILE_DIM + holder
    input wire [           TILE_DIM-1:0] others_wait,
    input wire [  TILE_DIM*TILE_DIM-1:0] next_hot,
    input wire [TILE_DIM*QUEUE_BITS-1:0] next_queue,

    // column pool credits from the outputs
    input wire [        TILE_DIM-1:0] out_ccrd_valid_q,
    input wire [TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q,
    input wire [        TILE_DIM-1:0] out_ccrd_pool_q,

    // pops, one per pool
    output wire [TILE_DIM-1:0] pool_win,
    output wire [TILE_DIM-1:0] pick_ready,

    // launches, one per column channel
    output wire [          TILE_DIM-1:0] til_launch_valid,
    output wire [TILE_DIM*TILE_BITS-1:0] til_launch_pool,
    output wire [          TILE_DIM-1:0] til_launch_cpool,
    output wire [          TILE_DIM-1:0] til_launch_head,
    output wire [  TILE_DIM*QL_BITS-1:0] til_launch_ql,

    // lane per (class, level), turns and column pool credits, index column*QUEUES + lane
    output reg  [                                    TILE_DIM*QUEUES-1:0] lane_busy_q,
    output reg  [                                    TILE_DIM*QUEUES-1:0] turn_valid_q,
    output reg  [                          TILE_DIM*QUEUES*TILE_BITS-1:0] turn_pool_q,
    output reg  [                         TILE_DIM*QUEUES*QUEUE_BITS-1:0] turn_queue_q,
    output wire [                           TILE_DIM*QUEUES*TILE_DIM-1:0] turn_mine,
    output reg  [               TILE_DIM*QUEUES*$clog2(POOL_RSV + 1)-1:0] rsv_credit_q,
    output reg  [TILE_DIM*$clog2(POOL_FLITS - QUEUES * POOL_RSV + 1)-1:0] shared_credit_q,
    output wire [                                    TILE_DIM*QUEUES-1:0] rsv_credit_held,
    output wire [                                           TILE_DIM-1:0] shared_ready
);

  localparam integer SHARED_FLITS = POOL_FLITS - QUEUES * POOL_RSV;
  localparam integer RSV_BITS = $clog2(POOL_RSV + 1);
  localparam integer SHARED_BITS = $clog2(SHARED_FLITS + 1);
  localparam [RSV_BITS-1:0] RSV_FULL = POOL_RSV[RSV_BITS-1:0];
  localparam [SHARED_BITS-1:0] SHARED_FULL = SHARED_FLITS[SHARED_BITS-1:0];
  localparam CPOOL_RESERVED = 1'b0;
  localparam CPOOL_SHARED = 1'b1;

  genvar p, j, q;

  // column state by column
  wire [           QUEUES-1:0] lane_busy         [0:TILE_DIM-1];
  wire [           QUEUES-1:0] rsv_held          [0:TILE_DIM-1];
  wire [         TILE_DIM-1:0] rsv_return;
  wire [           QUEUES-1:0] turn_valid        [0:TILE_DIM-1];
  wire [ QUEUES*TILE_BITS-1:0] turn_pool         [0:TILE_DIM-1];
  wire [QUEUES*QUEUE_BITS-1:0] turn_queue        [0:TILE_DIM-1];

  // column choice
  wire [         TILE_DIM-1:0] column_req        [0:TILE_DIM-1];
  wire [         TILE_DIM-1:0] column_gnt        [0:TILE_DIM-1];
  wire [         TILE_DIM-1:0] column_any;
  wire [          QL_BITS-1:0] column_ql         [0:TILE_DIM-1];
  wire [         TILE_DIM-1:0] column_head;
  wire [         TILE_DIM-1:0] column_tail;
  wire [         TILE_DIM-1:0] column_next_valid;
  wire [        TILE_BITS-1:0] column_next_pool  [0:TILE_DIM-1];
  wire [       QUEUE_BITS-1:0] column_next_queue [0:TILE_DIM-1];

  generate
    // column pick
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_column
      reg     [ TILE_BITS-1:0] pool_index;
      reg     [   QL_BITS-1:0] ql;
      reg                      head;
      reg                      tail;
      reg                      cpool;
      reg                      next_valid;
      reg     [  TILE_DIM-1:0] next_holder_hot;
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
        next_holder_hot = {TILE_DIM{1'b0}};
        next_holder_queue = {QUEUE_BITS{1'b0}};
        for (k = 0; k < TILE_DIM; k = k + 1) begin
          pool_index = pool_index | ({TILE_BITS{column_gnt[j][k]}} & k[TILE_BITS-1:0]);
          next_valid = next_valid | (column_gnt[j][k] & others_wait[k]);
          next_holder_hot = next_holder_hot
              | ({TILE_DIM{column_gnt[j][k]}} & next_hot[k*TILE_DIM+:TILE_DIM]);
          next_holder_queue = next_holder_queue
              | ({QUEUE_BITS{column_gnt[j][k]}} & next_queue[k*QUEUE_BITS+:QUEUE_BITS]);
          ql = ql | ({QL_BITS{column_gnt[j][k]}} & pick_lane_q[(j*TILE_DIM+k)*QL_BITS+:QL_BITS]);
          head = head | (column_gnt[j][k] & pick_head_q[k]);
          tail = tail | (column_gnt[j][k] & pick_tail_q[k]);
          cpool = cpool | (column_gnt[j][k] & pick_cpool[k]);
        end
        next_holder_pool = {TILE_BITS{1'b0}};
        for (k = 0; k < TILE_DIM; k = k + 1) begin
          next_holder_pool = next_holder_pool | ({TILE_BITS{next_holder_hot[k]}} & k[TILE_BITS-1:0]);
        end
      end

      assign column_ql[j] = ql;
      assign til_launch_ql[j*QL_BITS+:QL_BITS] = ql;
      assign column_head[j] = head;
      assign til_launch_head[j] = head;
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

      assign pool_win[p]   = |won;
      assign pick_ready[p] = |asked;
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

      for (q = 0; q < QUEUES; q = q + 1) begin : g_ready
        assign rsv_held[j][q] = (rsv_credit_q[(j*QUEUES+q)*RSV_BITS+:RSV_BITS] != {RSV_BITS{1'b0}});
        assign rsv_credit_held[j*QUEUES+q] = rsv_held[j][q];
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

        // holder pool of the turn, decoded for the first check of each pool
        for (p = 0; p < TILE_DIM; p = p + 1) begin : g_mine
          localparam [TILE_BITS-1:0] POOL_ID = p;

          assign turn_mine[LANE*TILE_DIM+p] = (turn_pool_q[LANE*TILE_BITS+:TILE_BITS] == POOL_ID);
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
