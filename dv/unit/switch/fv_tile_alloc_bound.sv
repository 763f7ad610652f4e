// Proof wrapper for the lane turns and the row-pool head bound of rvr_tile_alloc at
// TILE_DIM 2 with two queues
module fv_tile_alloc_bound (
    input wire       clk,
    input wire       rst_n,
    input wire [3:0] stored_valid,
    input wire [3:0] stored_head,
    input wire [3:0] stored_tail,
    input wire [3:0] stored_orow,
    input wire [3:0] stored_ql,
    input wire [3:0] stored_second_valid,
    input wire [3:0] stored_second_head,
    input wire [3:0] stored_second_tail,
    input wire [3:0] stored_second_orow,
    input wire [3:0] stored_second_ql,
    input wire       tile_col,
    input wire [1:0] row_valid,
    input wire [1:0] row_col,
    input wire [1:0] row_vc,
    input wire [1:0] row_orow,
    input wire [1:0] row_class,
    input wire [1:0] row_level,
    input wire [1:0] row_head,
    input wire [1:0] row_tail,
    input wire [1:0] ccrd_valid,
    input wire [1:0] ccrd_ql,
    input wire [1:0] ccrd_pool
);

  localparam integer TILE_DIM = 2;
  localparam integer QUEUES = 2;
  localparam integer HEADS = TILE_DIM * QUEUES;
  localparam integer POOL_RSV = 1;
  localparam integer SHARED = 2;
  localparam integer POOL_FLITS = QUEUES * POOL_RSV + SHARED;
  localparam integer AGE_T3 = 16;
  localparam integer PICK_SPAN = AGE_T3 + TILE_DIM + 1;
  localparam integer HEAD_BOUND = 2 * (2 * AGE_T3 + QUEUES * PICK_SPAN + TILE_DIM);
  localparam integer OUT_BITS = 3;

  wire [1:0] pop_valid;
  wire [1:0] pop_queue;
  wire [1:0] launch_valid;
  wire [1:0] launch_pool;
  wire [1:0] launch_cpool;

  rvr_tile_alloc #(
      .TILE_DIM(TILE_DIM),
      .TILE_BITS(1),
      .QUEUES(QUEUES),
      .QUEUE_BITS(1),
      .QL_BITS(1),
      .CLASS_BITS(1),
      .LEVEL_BITS(1),
      .LEVELS(1),
      .POOL_FLITS(POOL_FLITS),
      .POOL_RSV(POOL_RSV)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tile_col(tile_col),
      .til_head_valid(stored_valid),
      .til_head_head(stored_head),
      .til_head_tail(stored_tail),
      .til_head_orow(stored_orow),
      .til_head_ql(stored_ql),
      .til_second_valid(stored_second_valid),
      .til_second_head(stored_second_head),
      .til_second_tail(stored_second_tail),
      .til_second_orow(stored_second_orow),
      .til_second_ql(stored_second_ql),
      .inp_row_valid_s6(row_valid),
      .inp_row_col_s6(row_col),
      .inp_row_vc_s6(row_vc),
      .inp_row_orow_s6(row_orow),
      .inp_row_class_s6(row_class),
      .inp_row_level_s6(row_level),
      .inp_row_head_s6(row_head),
      .inp_row_tail_s6(row_tail),
      .til_pop_valid(pop_valid),
      .til_pop_queue(pop_queue),
      .til_launch_valid(launch_valid),
      .til_launch_pool(launch_pool),
      .til_launch_cpool(launch_cpool),
      .out_ccrd_valid_q(ccrd_valid),
      .out_ccrd_ql_q(ccrd_ql),
      .out_ccrd_pool_q(ccrd_pool)
  );

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  integer h;
  integer j;
  integer q;

  // Entries as the pool shows them, built from the stored entries and the row flit
  // as rvr_pool does: the flit is the head of an empty queue and the second entry
  // of a queue with one. The one level of a class maps lane = class.
  reg [HEADS-1:0] head_valid;
  reg [HEADS-1:0] head_head;
  reg [HEADS-1:0] head_tail;
  reg [HEADS-1:0] head_orow;
  reg [HEADS-1:0] head_ql;
  reg [HEADS-1:0] second_valid;
  reg [HEADS-1:0] second_head;
  reg [HEADS-1:0] second_tail;
  reg [HEADS-1:0] second_orow;
  reg [HEADS-1:0] second_ql;
  reg             hit;
  reg             lone;

  always @(*) begin
    for (h = 0; h < HEADS; h = h + 1) begin
      hit = row_valid[h/QUEUES] && (row_col[h/QUEUES] == tile_col) && (row_vc[h/QUEUES] == (h % QUEUES));
      lone = stored_valid[h] && !stored_second_valid[h];
      head_valid[h] = stored_valid[h] || hit;
      head_head[h] = stored_valid[h] ? stored_head[h] : row_head[h/QUEUES];
      head_tail[h] = stored_valid[h] ? stored_tail[h] : row_tail[h/QUEUES];
      head_orow[h] = stored_valid[h] ? stored_orow[h] : row_orow[h/QUEUES];
      head_ql[h] = stored_valid[h] ? stored_ql[h] : row_class[h/QUEUES];
      second_valid[h] = stored_second_valid[h] || (lone && hit);
      second_head[h] = lone ? row_head[h/QUEUES] : stored_second_head[h];
      second_tail[h] = lone ? row_tail[h/QUEUES] : stored_second_tail[h];
      second_orow[h] = lone ? row_orow[h/QUEUES] : stored_second_orow[h];
      second_ql[h] = lone ? row_class[h/QUEUES] : stored_second_ql[h];
    end
  end

  // pops per head
  reg [HEADS-1:0] popped;

  always @(*) begin
    for (h = 0; h < HEADS; h = h + 1) popped[h] = pop_valid[h/QUEUES] && (pop_queue[h/QUEUES] == (h % QUEUES));
  end

  // Pool contract: a head stays until it is popped, the entry behind it moves up
  // on a pop, and the flits of a queue are whole packets on one lane. An entry that
  // the pool shows in one cycle is stored in the next.
  reg [HEADS-1:0] last_valid_q;
  reg [HEADS-1:0] last_head_q;
  reg [HEADS-1:0] last_tail_q;
  reg [HEADS-1:0] last_orow_q;
  reg [HEADS-1:0] last_ql_q;
  reg [HEADS-1:0] last_second_valid_q;
  reg [HEADS-1:0] last_second_head_q;
  reg [HEADS-1:0] last_second_tail_q;
  reg [HEADS-1:0] last_second_orow_q;
  reg [HEADS-1:0] last_second_ql_q;
  reg [HEADS-1:0] last_popped_q;
  reg [HEADS-1:0] open_q;
  reg [HEADS-1:0] open_orow_q;
  reg [HEADS-1:0] open_ql_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= '0;
      last_second_valid_q <= '0;
      last_popped_q <= '0;
      open_q <= '0;
      last_head_q <= '0;
      last_tail_q <= '0;
      last_orow_q <= '0;
      last_ql_q <= '0;
      last_second_head_q <= '0;
      last_second_tail_q <= '0;
      last_second_orow_q <= '0;
      last_second_ql_q <= '0;
      open_orow_q <= '0;
      open_ql_q <= '0;
    end else begin
      last_valid_q <= head_valid;
      last_head_q <= head_head;
      last_tail_q <= head_tail;
      last_orow_q <= head_orow;
      last_ql_q <= head_ql;
      last_second_valid_q <= second_valid;
      last_second_head_q <= second_head;
      last_second_tail_q <= second_tail;
      last_second_orow_q <= second_orow;
      last_second_ql_q <= second_ql;
      last_popped_q <= popped;
      for (h = 0; h < HEADS; h = h + 1) begin
        if (popped[h]) begin
          open_q[h] <= !head_tail[h];
          open_orow_q[h] <= head_orow[h];
          open_ql_q[h] <= head_ql[h];
        end
      end
    end
  end

  always @(*) begin
    for (h = 0; h < TILE_DIM; h = h + 1) assume (row_level[h] == 1'b0);
    if (rst_n && started_q) begin
      for (h = 0; h < HEADS; h = h + 1) begin
        if (last_valid_q[h] && !last_popped_q[h]) begin
          assume (stored_valid[h] && stored_head[h] == last_head_q[h] && stored_tail[h] == last_tail_q[h]
                  && stored_orow[h] == last_orow_q[h] && stored_ql[h] == last_ql_q[h]);
        end
        if (last_popped_q[h] && last_second_valid_q[h]) begin
          assume (stored_valid[h] && stored_head[h] == last_second_head_q[h]
                  && stored_tail[h] == last_second_tail_q[h] && stored_orow[h] == last_second_orow_q[h]
                  && stored_ql[h] == last_second_ql_q[h]);
        end
        if (last_second_valid_q[h] && !last_popped_q[h]) begin
          assume (stored_second_valid[h] && stored_second_head[h] == last_second_head_q[h]
                  && stored_second_tail[h] == last_second_tail_q[h]
                  && stored_second_orow[h] == last_second_orow_q[h]
                  && stored_second_ql[h] == last_second_ql_q[h]);
        end
      end
    end
    for (h = 0; h < HEADS; h = h + 1) begin
      if (stored_second_valid[h]) assume (stored_valid[h]);
      if (second_valid[h]) begin
        assume (head_valid[h]);
        assume (second_head[h] == head_tail[h]);
        if (!head_tail[h]) assume (second_orow[h] == head_orow[h] && second_ql[h] == head_ql[h]);
      end
      if (head_valid[h]) begin
        assume (head_head[h] == !open_q[h]);
        if (open_q[h]) assume (head_orow[h] == open_orow_q[h] && head_ql[h] == open_ql_q[h]);
      end
    end
  end

  // outputs return only credits that the tile has taken
  reg [OUT_BITS-1:0] out_rsv_q   [0:TILE_DIM-1][0:QUEUES-1];
  reg [OUT_BITS-1:0] out_shared_q[0:TILE_DIM-1];

  always @(*) begin
    for (j = 0; j < TILE_DIM; j = j + 1) begin
      if (ccrd_valid[j]) begin
        if (ccrd_pool[j]) assume (out_shared_q[j] != 0);
        else assume (out_rsv_q[j][ccrd_ql[j]] != 0);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (j = 0; j < TILE_DIM; j = j + 1) begin
        out_shared_q[j] <= 0;
        for (q = 0; q < QUEUES; q = q + 1) out_rsv_q[j][q] <= 0;
      end
    end else begin
      for (j = 0; j < TILE_DIM; j = j + 1) begin
        for (q = 0; q < QUEUES; q = q + 1) begin
          out_rsv_q[j][q] <= out_rsv_q[j][q]
              + ((launch_valid[j] && !launch_cpool[j] && dut.column_ql[j] == q) ? 1 : 0)
              - ((ccrd_valid[j] && !ccrd_pool[j] && ccrd_ql[j] == q) ? 1 : 0);
        end
        out_shared_q[j] <= out_shared_q[j] + ((launch_valid[j] && launch_cpool[j]) ? 1 : 0)
            - ((ccrd_valid[j] && ccrd_pool[j]) ? 1 : 0);
      end
    end
  end

  // Ready to go: a reserved column credit for the head's lane and, for a header, a
  // free lane whose turn is its own or nobody's. A body flit or a header that holds
  // the turn is in its own stretch, in which it stays ready until it pops.
  reg [HEADS-1:0] ready;
  reg [HEADS-1:0] own_stretch;
  reg [HEADS-1:0] last_own_ready_q;
  reg [7:0] ready_count_q[0:HEADS-1];
  integer lane;

  always @(*) begin
    for (h = 0; h < HEADS; h = h + 1) begin
      lane = head_orow[h] * QUEUES + head_ql[h];
      ready[h] = head_valid[h] && dut.rsv_credit_q[lane] != 0
          && (!head_head[h] || (!dut.lane_busy_q[lane]
              && (!dut.turn_valid_q[lane]
                  || (dut.turn_pool_q[lane] == h / QUEUES && dut.turn_queue_q[lane] == h % QUEUES))));
      own_stretch[h] = !head_head[h]
          || (dut.turn_valid_q[lane] && dut.turn_pool_q[lane] == h / QUEUES
              && dut.turn_queue_q[lane] == h % QUEUES);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_own_ready_q <= '0;
      for (h = 0; h < HEADS; h = h + 1) ready_count_q[h] <= 0;
    end else begin
      last_own_ready_q <= ready & own_stretch & ~popped;
      for (h = 0; h < HEADS; h = h + 1) begin
        if (popped[h] || !head_valid[h]) ready_count_q[h] <= 0;
        else if (ready[h] && ready_count_q[h] != 8'hFF) ready_count_q[h] <= ready_count_q[h] + 1;
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n && started_q) begin
      for (j = 0; j < TILE_DIM; j = j + 1) begin
        // only the holder's header takes a lane that has a turn
        assert (!(launch_valid[j] && dut.column_head[j] && dut.turn_valid_q[j*QUEUES+dut.column_ql[j]]
                  && (dut.turn_pool_q[j*QUEUES+dut.column_ql[j]] != launch_pool[j]
                      || dut.turn_queue_q[j*QUEUES+dut.column_ql[j]] != pop_queue[launch_pool[j]])));
        // the holder of a turn is a header for that lane at the head of its queue
        for (q = 0; q < QUEUES; q = q + 1) begin
          if (dut.turn_valid_q[j*QUEUES+q]) begin
            assert (head_valid[dut.turn_pool_q[j*QUEUES+q]*QUEUES+dut.turn_queue_q[j*QUEUES+q]]);
            assert (head_head[dut.turn_pool_q[j*QUEUES+q]*QUEUES+dut.turn_queue_q[j*QUEUES+q]]);
            assert (head_orow[dut.turn_pool_q[j*QUEUES+q]*QUEUES+dut.turn_queue_q[j*QUEUES+q]] == j);
            assert (head_ql[dut.turn_pool_q[j*QUEUES+q]*QUEUES+dut.turn_queue_q[j*QUEUES+q]] == q);
          end
        end
      end
      // helper invariants: an open packet holds its lane, one per lane, and every busy
      // lane has its open packet; column credits held plus credits out equal the pool
      for (h = 0; h < HEADS; h = h + 1) begin
        if (open_q[h]) assert (dut.lane_busy_q[open_orow_q[h]*QUEUES+open_ql_q[h]]);
        for (q = 0; q < HEADS; q = q + 1)
          if (q != h) assert (!(open_q[h] && open_q[q] && open_orow_q[h] == open_orow_q[q]
                                && open_ql_q[h] == open_ql_q[q]));
      end
      for (j = 0; j < TILE_DIM * QUEUES; j = j + 1) begin
        if (dut.lane_busy_q[j])
          assert ((open_q[0] && open_orow_q[0] * QUEUES + open_ql_q[0] == j)
                  || (open_q[1] && open_orow_q[1] * QUEUES + open_ql_q[1] == j)
                  || (open_q[2] && open_orow_q[2] * QUEUES + open_ql_q[2] == j)
                  || (open_q[3] && open_orow_q[3] * QUEUES + open_ql_q[3] == j));
      end
      for (j = 0; j < TILE_DIM; j = j + 1) begin
        for (h = 0; h < TILE_DIM; h = h + 1) begin
          assert (dut.pick_at_q[j*TILE_DIM+h] == (dut.pick_valid_q[h] && dut.pick_orow_q[h] == j));
          assert (dut.pick_lane_q[j*TILE_DIM+h] == dut.pick_ql_q[h]);
        end
        assert (dut.shared_credit_q[j*2+:2] + out_shared_q[j] == SHARED);
        for (q = 0; q < QUEUES; q = q + 1) assert (dut.rsv_credit_q[j*QUEUES+q] + out_rsv_q[j][q] == POOL_RSV);
      end
      // a head ready in its own stretch stays ready until it pops
      for (h = 0; h < HEADS; h = h + 1) assert (!last_own_ready_q[h] || ready[h]);
      // the turns are used: one is set, and a holder's header takes its lane
      cover (dut.turn_valid_q != '0);
      cover (launch_valid[0] && dut.column_head[0] && dut.turn_valid_q[dut.column_ql[0]]);
`ifdef HEAD_BOUND_PROOF
      for (h = 0; h < HEADS; h = h + 1) assert (ready_count_q[h] <= HEAD_BOUND);
`endif
    end
  end

endmodule
