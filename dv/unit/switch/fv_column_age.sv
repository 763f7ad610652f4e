// Age classes of the column arbiters of rvr_tile_alloc, with row pools of 4 flits
module fv_column_age #(
    parameter integer TILE_DIM = 2,
    parameter integer POOL_RSV = 1,
    parameter integer SHARED = 2,
    parameter integer COVER_WAIT = 0
) (
    input wire                                 clk,
    input wire                                 rst_n,
    input wire [                 TILE_DIM-1:0] row_valid,
    input wire [               TILE_DIM*3-1:0] row_vc,
    input wire [TILE_DIM*$clog2(TILE_DIM)-1:0] row_orow,
    input wire [                 TILE_DIM-1:0] row_class,
    input wire [               TILE_DIM*2-1:0] row_level,
    input wire [                 TILE_DIM-1:0] row_head,
    input wire [                 TILE_DIM-1:0] row_tail,
    input wire [                 TILE_DIM-1:0] ccrd_valid,
    input wire [               TILE_DIM*3-1:0] ccrd_ql,
    input wire [                 TILE_DIM-1:0] ccrd_pool
);

  // Six VCs of two classes per pool, VC v of class v / 3 as in the router, and three
  // levels, so a column channel has six lanes (lane = class * 3 + level).
  localparam integer TILE_BITS = $clog2(TILE_DIM);
  localparam integer QUEUES = 6;
  localparam integer QUEUE_BITS = 3;
  localparam integer LEVELS = 3;
  localparam integer QL_BITS = 3;
  localparam integer HEADS = TILE_DIM * QUEUES;
  localparam integer POOL_DEPTH = 4;
  localparam integer USED_BITS = 3;
  localparam integer MAX_PACKET = 9;
  localparam integer POOL_FLITS = QUEUES * POOL_RSV + SHARED;
  localparam integer OUT_BITS = $clog2(SHARED + 1) + 1;
  localparam integer SIDE_HEAD = 0;
  localparam integer SIDE_TAIL = 1;
  localparam integer SIDE_QL_LSB = 2;
  localparam integer SIDE_OROW_LSB = SIDE_QL_LSB + QL_BITS;
  localparam integer SIDE_BITS = SIDE_OROW_LSB + TILE_BITS;
  localparam [TILE_BITS-1:0] TILE_COL = {TILE_BITS{1'b0}};

  // start in reset
  reg started_q = 1'b0;

  always @(posedge clk) begin
    started_q <= 1'b1;
  end

  always @(*) begin
    if (!started_q) assume (!rst_n);
  end

  // row pools, hooked up as rvr_tile does
  wire [              HEADS-1:0] head_valid;
  wire [              HEADS-1:0] head_head;
  wire [              HEADS-1:0] head_tail;
  wire [    HEADS*TILE_BITS-1:0] head_orow;
  wire [      HEADS*QL_BITS-1:0] head_ql;
  wire [              HEADS-1:0] second_valid;
  wire [              HEADS-1:0] second_head;
  wire [              HEADS-1:0] second_tail;
  wire [    HEADS*TILE_BITS-1:0] second_orow;
  wire [      HEADS*QL_BITS-1:0] second_ql;
  wire [           TILE_DIM-1:0] pop_valid;
  wire [TILE_DIM*QUEUE_BITS-1:0] pop_queue;
  wire [           TILE_DIM-1:0] launch_valid;
  wire [ TILE_DIM*TILE_BITS-1:0] launch_pool;
  wire [           TILE_DIM-1:0] launch_cpool;

  genvar i;
  genvar q;
  generate
    for (i = 0; i < TILE_DIM; i = i + 1) begin : g_pool
      wire [       SIDE_BITS-1:0] side;
      wire [         QL_BITS-1:0] ql;
      wire [QUEUES*SIDE_BITS-1:0] stored_head_side;
      wire [QUEUES*SIDE_BITS-1:0] stored_second_side;

      assign ql   = (row_class[i] ? 3'd3 : 3'd0) + {1'b0, row_level[i*2+:2]};
      assign side = {row_orow[i*TILE_BITS+:TILE_BITS], ql, row_tail[i], row_head[i]};

      rvr_pool #(
          .DEPTH(POOL_DEPTH),
          .QUEUES(QUEUES),
          .DATA_BITS(1),
          .SIDE_BITS(SIDE_BITS),
          .BYPASS(0)
      ) u_row_pool (
          .clk(clk),
          .rst_n(rst_n),
          .wr_valid(row_valid[i]),
          .wr_queue(row_vc[i*QUEUE_BITS+:QUEUE_BITS]),
          .wr_data(1'b0),
          .wr_side(side),
          .head_valid(),
          .head_side(),
          .second_valid(),
          .second_side(),
          .stored_head_valid(head_valid[i*QUEUES+:QUEUES]),
          .stored_head_side(stored_head_side),
          .stored_second_valid(second_valid[i*QUEUES+:QUEUES]),
          .stored_second_side(stored_second_side),
          .pop_valid(pop_valid[i]),
          .pop_queue(pop_queue[i*QUEUE_BITS+:QUEUE_BITS]),
          .out_valid(),
          .out_data(),
          .out_side()
      );

      for (q = 0; q < QUEUES; q = q + 1) begin : g_head
        localparam integer IDX = i * QUEUES + q;
        wire [SIDE_BITS-1:0] head_fields = stored_head_side[q*SIDE_BITS+:SIDE_BITS];
        wire [SIDE_BITS-1:0] second_fields = stored_second_side[q*SIDE_BITS+:SIDE_BITS];

        assign head_head[IDX] = head_fields[SIDE_HEAD];
        assign head_tail[IDX] = head_fields[SIDE_TAIL];
        assign head_ql[IDX*QL_BITS+:QL_BITS] = head_fields[SIDE_QL_LSB+:QL_BITS];
        assign head_orow[IDX*TILE_BITS+:TILE_BITS] = head_fields[SIDE_OROW_LSB+:TILE_BITS];
        assign second_head[IDX] = second_fields[SIDE_HEAD];
        assign second_tail[IDX] = second_fields[SIDE_TAIL];
        assign second_ql[IDX*QL_BITS+:QL_BITS] = second_fields[SIDE_QL_LSB+:QL_BITS];
        assign second_orow[IDX*TILE_BITS+:TILE_BITS] = second_fields[SIDE_OROW_LSB+:TILE_BITS];
      end
    end
  endgenerate

  rvr_tile_alloc #(
      .TILE_DIM(TILE_DIM),
      .TILE_BITS(TILE_BITS),
      .QUEUES(QUEUES),
      .QUEUE_BITS(QUEUE_BITS),
      .QL_BITS(QL_BITS),
      .CLASS_BITS(1),
      .LEVEL_BITS(2),
      .LEVELS(LEVELS),
      .POOL_FLITS(POOL_FLITS),
      .POOL_RSV(POOL_RSV)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tile_col(TILE_COL),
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
      .inp_row_col_s6({TILE_DIM{TILE_COL}}),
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

  // Row bus contract: every VC of an input sends whole packets of 1 to 9 flits on one
  // output row and lane, and a pool is written only while it has a free slot.
  reg     [     HEADS-1:0] open_q;
  reg     [ TILE_BITS-1:0] open_orow_q [   0:HEADS-1];
  reg     [           1:0] open_level_q[   0:HEADS-1];
  reg     [           3:0] open_flits_q[   0:HEADS-1];
  reg     [ USED_BITS-1:0] used_q      [0:TILE_DIM-1];
  reg     [QUEUE_BITS-1:0] vc;
  integer                  w;
  integer                  written;
  integer                  h;
  integer                  p;

  always @(*) begin
    for (w = 0; w < TILE_DIM; w = w + 1) begin
      vc = row_vc[w*QUEUE_BITS+:QUEUE_BITS];
      assume (vc < QUEUES);
      assume (row_level[w*2+:2] < LEVELS);
      assume (row_class[w] == (vc >= LEVELS));
      if (row_valid[w]) begin
        written = w * QUEUES + vc;
        assume (used_q[w] < POOL_DEPTH);
        assume (row_head[w] == !open_q[written]);
        if (open_q[written]) begin
          assume (row_orow[w*TILE_BITS+:TILE_BITS] == open_orow_q[written]);
          assume (row_level[w*2+:2] == open_level_q[written]);
        end
        if (open_flits_q[written] == MAX_PACKET - 1) assume (row_tail[w]);
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {HEADS{1'b0}};
      for (h = 0; h < HEADS; h = h + 1) begin
        open_orow_q[h]  <= {TILE_BITS{1'b0}};
        open_level_q[h] <= 2'd0;
        open_flits_q[h] <= 4'd0;
      end
      for (p = 0; p < TILE_DIM; p = p + 1) used_q[p] <= {USED_BITS{1'b0}};
    end else begin
      for (p = 0; p < TILE_DIM; p = p + 1) begin
        used_q[p] <= used_q[p] + row_valid[p] - pop_valid[p];
        if (row_valid[p]) begin
          h = p * QUEUES + row_vc[p*QUEUE_BITS+:QUEUE_BITS];
          open_q[h] <= !row_tail[p];
          open_orow_q[h] <= row_orow[p*TILE_BITS+:TILE_BITS];
          open_level_q[h] <= row_level[p*2+:2];
          open_flits_q[h] <= row_tail[p] ? 4'd0 : open_flits_q[h] + 4'd1;
        end
      end
    end
  end

  // outputs return only credits that the tile has taken
  reg     [OUT_BITS-1:0] out_rsv_q   [0:TILE_DIM-1] [0:QUEUES-1];
  reg     [OUT_BITS-1:0] out_shared_q[0:TILE_DIM-1];
  integer                j;
  integer                k;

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
        for (k = 0; k < QUEUES; k = k + 1) out_rsv_q[j][k] <= 0;
      end
    end else begin
      for (j = 0; j < TILE_DIM; j = j + 1) begin
        for (k = 0; k < QUEUES; k = k + 1) begin
          out_rsv_q[j][k] <= out_rsv_q[j][k]
              + ((launch_valid[j] && !launch_cpool[j] && dut.column_ql[j] == k) ? 1 : 0)
              - ((ccrd_valid[j] && !ccrd_pool[j] && ccrd_ql[j*QL_BITS+:QL_BITS] == k) ? 1 : 0);
        end
        out_shared_q[j] <= out_shared_q[j] + ((launch_valid[j] && launch_cpool[j]) ? 1 : 0)
            - ((ccrd_valid[j] && ccrd_pool[j]) ? 1 : 0);
      end
    end
  end

  // service order and age classes of every column arbiter
  genvar c;
  genvar g;
  generate
    for (c = 0; c < TILE_DIM; c = c + 1) begin : g_column
      wire [TILE_DIM*5-1:0] wait_count;
      wire [TILE_DIM*2-1:0] age;

      for (g = 0; g < TILE_DIM; g = g + 1) begin : g_field
        assign wait_count[g*5+:5] = dut.u_columns.g_column[c].u_column_arb.wait_q[g];
        assign age[g*2+:2] = dut.u_columns.g_column[c].u_column_arb.age_q[g];
      end

      fv_column_age_rank #(
          .N(TILE_DIM)
      ) u_rank (
          .clk(clk),
          .rst_n(rst_n),
          .gnt(dut.u_columns.g_column[c].u_column_arb.gnt),
          .wait_count(wait_count),
          .age(age),
          .rr_mask(dut.u_columns.g_column[c].u_column_arb.rr_mask_q)
      );
    end
  endgenerate

  // Covers at column channel 0: a request that has waited COVER_WAIT cycles, by default
  // the longest wait that the service order allows, and where that wait is in a class
  // above 0, a request of that class granted while a younger one waits.
  localparam integer TOP_WAIT = (TILE_DIM >= 5) ? 16 : (TILE_DIM == 4) ? 8 : (TILE_DIM == 3) ? 4 : 1;
  localparam integer REACH_WAIT = (COVER_WAIT != 0) ? COVER_WAIT : TOP_WAIT;
  localparam [1:0] REACH_CLASS = (REACH_WAIT >= 16) ? 2'd3 : (REACH_WAIT >= 8) ? 2'd2
      : (REACH_WAIT >= 4) ? 2'd1 : 2'd0;

  wire    [TILE_DIM-1:0] column_req = dut.u_columns.g_column[0].u_column_arb.req;
  wire    [TILE_DIM-1:0] column_gnt = dut.u_columns.g_column[0].u_column_arb.gnt;
  reg     [TILE_DIM-1:0] longest;
  reg     [TILE_DIM-1:0] top;
  integer                r;

  always @(*) begin
    for (r = 0; r < TILE_DIM; r = r + 1) begin
      longest[r] = column_req[r] && (dut.u_columns.g_column[0].u_column_arb.wait_q[r] == REACH_WAIT);
      top[r] = column_req[r] && (dut.u_columns.g_column[0].u_column_arb.age_q[r] == REACH_CLASS);
    end
  end

  always @(*) begin
    if (rst_n) cover (|longest);
  end

  generate
    if (REACH_CLASS != 0) begin : g_class_wins
      always @(*) begin
        if (rst_n) cover (|(column_gnt & top) && |(column_req & ~top));
      end
    end
  endgenerate

endmodule
