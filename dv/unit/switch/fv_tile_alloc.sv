// Proof wrapper for rvr_tile_alloc at radix 4: exclusivity, lanes, column credits
module fv_tile_alloc (
    input wire        clk,
    input wire        rst_n,
    input wire [23:0] head_valid,
    input wire [23:0] head_head,
    input wire [23:0] head_tail,
    input wire [23:0] head_orow,
    input wire [95:0] head_ql,
    input wire [23:0] second_valid,
    input wire [23:0] second_head,
    input wire [23:0] second_tail,
    input wire [23:0] second_orow,
    input wire [95:0] second_ql,
    input wire        tile_col,
    input wire [ 1:0] row_valid,
    input wire [ 1:0] row_col,
    input wire [ 7:0] row_vc,
    input wire [ 1:0] row_orow,
    input wire [ 3:0] row_class,
    input wire [ 3:0] row_level,
    input wire [ 1:0] row_head,
    input wire [ 1:0] row_tail,
    input wire [ 1:0] ccrd_valid,
    input wire [ 7:0] ccrd_ql,
    input wire [ 1:0] ccrd_pool
);

  localparam integer TILE_DIM = 2;
  localparam integer QUEUES = 12;
  localparam integer QL_BITS = 4;
  localparam integer POOL_RSV = 1;
  localparam integer SHARED = 2;
  localparam integer POOL_FLITS = QUEUES * POOL_RSV + SHARED;
  localparam integer OUT_BITS = 3;

  wire [1:0] pop_valid;
  wire [7:0] pop_queue;
  wire [1:0] launch_valid;
  wire [1:0] launch_pool;
  wire [1:0] launch_cpool;

  rvr_tile_alloc #(
      .TILE_DIM(TILE_DIM),
      .TILE_BITS(1),
      .QUEUES(QUEUES),
      .QUEUE_BITS(4),
      .QL_BITS(QL_BITS),
      .POOL_FLITS(POOL_FLITS),
      .POOL_RSV(POOL_RSV)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tile_col(tile_col),
      .til_head_valid(head_valid),
      .til_head_head(head_head),
      .til_head_tail(head_tail),
      .til_head_orow(head_orow),
      .til_head_ql(head_ql),
      .til_second_valid(second_valid),
      .til_second_head(second_head),
      .til_second_tail(second_tail),
      .til_second_orow(second_orow),
      .til_second_ql(second_ql),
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

  // heads and row flits name a real (class, level)
  genvar h;
  generate
    for (h = 0; h < TILE_DIM; h = h + 1) begin : g_rows
      always @(*) assume (row_level[h*2+:2] < 3);
    end
    for (h = 0; h < TILE_DIM * QUEUES; h = h + 1) begin : g_heads
      always @(*) assume (head_ql[h*QL_BITS+:QL_BITS] < QUEUES);
      always @(*) assume (second_ql[h*QL_BITS+:QL_BITS] < QUEUES);
    end
  endgenerate

  // outputs return only credits that the tile has taken
  reg [OUT_BITS-1:0] out_rsv_q   [0:TILE_DIM-1][0:QUEUES-1];
  reg [OUT_BITS-1:0] out_shared_q[0:TILE_DIM-1];
  integer j, q;

  always @(*) begin
    for (j = 0; j < TILE_DIM; j = j + 1) begin
      if (ccrd_valid[j]) begin
        assume (ccrd_ql[j*QL_BITS+:QL_BITS] < QUEUES);
        if (ccrd_pool[j])
          assume (out_shared_q[j] != 0);
          else assume (out_rsv_q[j][ccrd_ql[j*QL_BITS+:QL_BITS]] != 0);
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
              - ((ccrd_valid[j] && !ccrd_pool[j] && ccrd_ql[j*QL_BITS+:QL_BITS] == q) ? 1 : 0);
        end
        out_shared_q[j] <= out_shared_q[j] + ((launch_valid[j] && launch_cpool[j]) ? 1 : 0)
            - ((ccrd_valid[j] && ccrd_pool[j]) ? 1 : 0);
      end
    end
  end

  // properties
  always @(*) begin
    if (rst_n) begin
      // a pool feeds one column channel, and every pop is a launch
      assert (!(launch_valid[0] && launch_valid[1] && launch_pool[0] == launch_pool[1]));
      assert (pop_valid[0] == ((launch_valid[0] && launch_pool[0] == 1'b0)
                               || (launch_valid[1] && launch_pool[1] == 1'b0)));
      assert (pop_valid[1] == ((launch_valid[0] && launch_pool[0] == 1'b1)
                               || (launch_valid[1] && launch_pool[1] == 1'b1)));
      for (j = 0; j < TILE_DIM; j = j + 1) begin
        // a header takes a free lane only
        assert (!(launch_valid[j] && dut.column_head[j]
                  && dut.lane_busy_q[j*QUEUES+dut.column_ql[j]]));
        // each column arbiter's copy of a pick names the pick's column and lane
        for (q = 0; q < TILE_DIM; q = q + 1) begin
          assert (dut.pick_at_q[j*TILE_DIM+q] == (dut.pick_valid_q[q] && dut.pick_orow_q[q] == j));
          assert (dut.pick_lane_q[(j*TILE_DIM+q)*QL_BITS+:QL_BITS] == dut.pick_ql_q[q*QL_BITS+:QL_BITS]);
        end
        // column credits held plus credits out equal the pool
        assert (dut.shared_credit_q[j*2+:2] + out_shared_q[j] == SHARED);
        for (q = 0; q < QUEUES; q = q + 1) begin
          assert (dut.rsv_credit_q[j*QUEUES+q] + out_rsv_q[j][q] == POOL_RSV);
        end
      end
    end
  end

endmodule
