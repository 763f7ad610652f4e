// Switch tile at one row and column of the tile array.
// Every input lane of the row has its own row pool, queued by input VC, which takes
// the lane's flits addressed to this tile column. The row allocator registers one
// queue pick per pool, from the pools' stored entries and the row bus flits of the
// cycle, then pops at most one flit per pool and launches at most one per column
// channel each cycle, and the popped flits are muxed onto the column channel registers
// one cycle later. A header crosses the tile in three clock edges at zero load.
module rvr_tile #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    cfg_tile_row,
    cfg_tile_col,
    inp_row_valid_s6,
    inp_row_data_s6,
    inp_row_col_s6,
    inp_row_orow_s6,
    inp_row_vc_s6,
    inp_row_level_s6,
    inp_row_class_s6,
    inp_row_head_s6,
    inp_row_tail_s6,
    inp_row_stomp_s6,
    inp_row_pool_s6,
    til_rcrd_valid_q,
    til_rcrd_vc_q,
    til_rcrd_pool_q,
    til_col_valid_s8,
    til_col_data_s8,
    til_col_head_s8,
    til_col_tail_s8,
    til_col_stomp_s8,
    til_col_ql_s8,
    til_col_pool_s8,
    til_col_inport_s8,
    til_col_invc_s8,
    out_ccrd_valid_q,
    out_ccrd_ql_q,
    out_ccrd_pool_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer LEVEL_BITS = 2;
  localparam integer CLASS_BITS = 2;
  localparam integer QL_BITS = 4;

  input wire clk;
  input wire rst_n;
  input wire [TILE_BITS-1:0] cfg_tile_row;
  input wire [TILE_BITS-1:0] cfg_tile_col;

  // row bus lanes
  input wire [TILE_DIM-1:0] inp_row_valid_s6;
  input wire [TILE_DIM*FLIT_BITS-1:0] inp_row_data_s6;
  input wire [TILE_DIM*TILE_BITS-1:0] inp_row_col_s6;
  input wire [TILE_DIM*TILE_BITS-1:0] inp_row_orow_s6;
  input wire [TILE_DIM*VC_BITS-1:0] inp_row_vc_s6;
  input wire [TILE_DIM*LEVEL_BITS-1:0] inp_row_level_s6;
  input wire [TILE_DIM*CLASS_BITS-1:0] inp_row_class_s6;
  input wire [TILE_DIM-1:0] inp_row_head_s6;
  input wire [TILE_DIM-1:0] inp_row_tail_s6;
  input wire [TILE_DIM-1:0] inp_row_stomp_s6;
  input wire [TILE_DIM-1:0] inp_row_pool_s6;

  // row pool credits
  output reg [TILE_DIM-1:0] til_rcrd_valid_q;
  output reg [TILE_DIM*VC_BITS-1:0] til_rcrd_vc_q;
  output reg [TILE_DIM-1:0] til_rcrd_pool_q;

  // column channels
  output reg [TILE_DIM-1:0] til_col_valid_s8;
  output reg [TILE_DIM*FLIT_BITS-1:0] til_col_data_s8;
  output reg [TILE_DIM-1:0] til_col_head_s8;
  output reg [TILE_DIM-1:0] til_col_tail_s8;
  output reg [TILE_DIM-1:0] til_col_stomp_s8;
  output reg [TILE_DIM*QL_BITS-1:0] til_col_ql_s8;
  output reg [TILE_DIM-1:0] til_col_pool_s8;
  output reg [TILE_DIM*PORT_BITS-1:0] til_col_inport_s8;
  output reg [TILE_DIM*VC_BITS-1:0] til_col_invc_s8;

  // column pool credits
  input wire [TILE_DIM-1:0] out_ccrd_valid_q;
  input wire [TILE_DIM*QL_BITS-1:0] out_ccrd_ql_q;
  input wire [TILE_DIM-1:0] out_ccrd_pool_q;

  localparam integer QUEUES = VCS;
  wire [PORT_BITS-1:0] first_inport = {cfg_tile_row, {(PORT_BITS - TILE_BITS) {1'b0}}};

  // row pool sideband fields
  localparam integer SIDE_HEAD = 0;
  localparam integer SIDE_TAIL = 1;
  localparam integer SIDE_STOMP = 2;
  localparam integer SIDE_POOL = 3;
  localparam integer SIDE_QL_LSB = 4;
  localparam integer SIDE_OROW_LSB = SIDE_QL_LSB + QL_BITS;
  localparam integer SIDE_BITS = SIDE_OROW_LSB + TILE_BITS;

  genvar i, q, j;

  // row pools
  wire [          TILE_DIM*QUEUES-1:0] head_valid;
  wire [          TILE_DIM*QUEUES-1:0] head_head;
  wire [          TILE_DIM*QUEUES-1:0] head_tail;
  wire [TILE_DIM*QUEUES*TILE_BITS-1:0] head_orow;
  wire [  TILE_DIM*QUEUES*QL_BITS-1:0] head_ql;
  wire [TILE_DIM*QUEUES*SIDE_BITS-1:0] head_side;
  wire [          TILE_DIM*QUEUES-1:0] second_valid;
  wire [          TILE_DIM*QUEUES-1:0] second_head;
  wire [          TILE_DIM*QUEUES-1:0] second_tail;
  wire [TILE_DIM*QUEUES*TILE_BITS-1:0] second_orow;
  wire [  TILE_DIM*QUEUES*QL_BITS-1:0] second_ql;
  wire [TILE_DIM*QUEUES*SIDE_BITS-1:0] second_side;
  wire [                 TILE_DIM-1:0] pop_valid;
  wire [         TILE_DIM*VC_BITS-1:0] pop_queue;
  wire [                 TILE_DIM-1:0] pool_out_valid;
  wire [       TILE_DIM*FLIT_BITS-1:0] pool_out_data;
  wire [       TILE_DIM*SIDE_BITS-1:0] pool_out_side;
  wire [                 TILE_DIM-1:0] pop_pool_bit;

  generate
    for (i = 0; i < TILE_DIM; i = i + 1) begin : g_pool
      wire                 take;
      wire [  QL_BITS-1:0] ql;
      wire [SIDE_BITS-1:0] side;
      wire [SIDE_BITS-1:0] popped_side;
      wire [SIDE_BITS-1:0] queue_side  [0:QUEUES-1];

      // (class, level) to column pool queue, class*3 + level
      assign ql = {inp_row_class_s6[i*CLASS_BITS+:CLASS_BITS], 1'b0}
          + {2'b00, inp_row_class_s6[i*CLASS_BITS+:CLASS_BITS]}
          + {2'b00, inp_row_level_s6[i*LEVEL_BITS+:LEVEL_BITS]};
      assign take = inp_row_valid_s6[i] && (inp_row_col_s6[i*TILE_BITS+:TILE_BITS] == cfg_tile_col);
      assign side = {
        inp_row_orow_s6[i*TILE_BITS+:TILE_BITS],
        ql,
        inp_row_pool_s6[i],
        inp_row_stomp_s6[i],
        inp_row_tail_s6[i],
        inp_row_head_s6[i]
      };

      // A row pool flit is picked one cycle after its write at the earliest, so the
      // pool has no bypass. Its counts and free list take the pop one cycle late,
      // which the row credit loop covers, because a freed slot is written again four
      // cycles after its pop at the earliest.
      rvr_pool #(
          .DEPTH(POOL_FLITS),
          .QUEUES(QUEUES),
          .DATA_BITS(FLIT_BITS),
          .SIDE_BITS(SIDE_BITS),
          .BYPASS(0),
          .POP_STAGE(1)
      ) u_row_pool (
          .clk(clk),
          .rst_n(rst_n),
          .wr_valid(take),
          .wr_queue(inp_row_vc_s6[i*VC_BITS+:VC_BITS]),
          .wr_data(inp_row_data_s6[i*FLIT_BITS+:FLIT_BITS]),
          .wr_side(side),
          .head_valid(),
          .head_side(),
          .second_valid(),
          .second_side(),
          .stored_head_valid(head_valid[i*QUEUES+:QUEUES]),
          .stored_head_side(head_side[i*QUEUES*SIDE_BITS+:QUEUES*SIDE_BITS]),
          .stored_second_valid(second_valid[i*QUEUES+:QUEUES]),
          .stored_second_side(second_side[i*QUEUES*SIDE_BITS+:QUEUES*SIDE_BITS]),
          .pop_valid(pop_valid[i]),
          .pop_queue(pop_queue[i*VC_BITS+:VC_BITS]),
          .out_valid(pool_out_valid[i]),
          .out_data(pool_out_data[i*FLIT_BITS+:FLIT_BITS]),
          .out_side(pool_out_side[i*SIDE_BITS+:SIDE_BITS])
      );

      // stored head fields for the allocator
      for (q = 0; q < QUEUES; q = q + 1) begin : g_head
        localparam integer IDX = i * QUEUES + q;
        wire [SIDE_BITS-1:0] head_fields;
        wire [SIDE_BITS-1:0] second_fields;

        assign head_fields = head_side[IDX*SIDE_BITS+:SIDE_BITS];
        assign second_fields = second_side[IDX*SIDE_BITS+:SIDE_BITS];
        assign queue_side[q] = head_fields;
        assign head_head[IDX] = head_fields[SIDE_HEAD];
        assign head_tail[IDX] = head_fields[SIDE_TAIL];
        assign head_ql[IDX*QL_BITS+:QL_BITS] = head_fields[SIDE_QL_LSB+:QL_BITS];
        assign head_orow[IDX*TILE_BITS+:TILE_BITS] = head_fields[SIDE_OROW_LSB+:TILE_BITS];
        assign second_head[IDX] = second_fields[SIDE_HEAD];
        assign second_tail[IDX] = second_fields[SIDE_TAIL];
        assign second_ql[IDX*QL_BITS+:QL_BITS] = second_fields[SIDE_QL_LSB+:QL_BITS];
        assign second_orow[IDX*TILE_BITS+:TILE_BITS] = second_fields[SIDE_OROW_LSB+:TILE_BITS];
      end

      assign popped_side = queue_side[pop_queue[i*VC_BITS+:VC_BITS]];
      assign pop_pool_bit[i] = popped_side[SIDE_POOL];
    end
  endgenerate

  // row arbitration
  wire [          TILE_DIM-1:0] launch_valid;
  wire [TILE_DIM*TILE_BITS-1:0] launch_pool;
  wire [          TILE_DIM-1:0] launch_cpool;

  rvr_tile_alloc #(
      .TILE_DIM(TILE_DIM),
      .TILE_BITS(TILE_BITS),
      .QUEUES(QUEUES),
      .QUEUE_BITS(VC_BITS),
      .QL_BITS(QL_BITS),
      .CLASS_BITS(CLASS_BITS),
      .LEVEL_BITS(LEVEL_BITS),
      .LEVELS(LEVELS),
      .POOL_FLITS(POOL_FLITS),
      .POOL_RSV(POOL_RSV)
  ) u_alloc (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_tile_col(cfg_tile_col),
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
      .inp_row_valid_s6(inp_row_valid_s6),
      .inp_row_col_s6(inp_row_col_s6),
      .inp_row_vc_s6(inp_row_vc_s6),
      .inp_row_orow_s6(inp_row_orow_s6),
      .inp_row_class_s6(inp_row_class_s6),
      .inp_row_level_s6(inp_row_level_s6),
      .inp_row_head_s6(inp_row_head_s6),
      .inp_row_tail_s6(inp_row_tail_s6),
      .til_pop_valid(pop_valid),
      .til_pop_queue(pop_queue),
      .til_launch_valid(launch_valid),
      .til_launch_pool(launch_pool),
      .til_launch_cpool(launch_cpool),
      .out_ccrd_valid_q(out_ccrd_valid_q),
      .out_ccrd_ql_q(out_ccrd_ql_q),
      .out_ccrd_pool_q(out_ccrd_pool_q)
  );

  // row pool credit per popped flit
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      til_rcrd_valid_q <= {TILE_DIM{1'b0}};
      til_rcrd_vc_q    <= {(TILE_DIM * VC_BITS) {1'b0}};
      til_rcrd_pool_q  <= {TILE_DIM{1'b0}};
    end else begin
      til_rcrd_valid_q <= pop_valid;
      til_rcrd_vc_q    <= pop_queue;
      til_rcrd_pool_q  <= pop_pool_bit;
    end
  end

  // launch register, one per column channel
  reg [          TILE_DIM-1:0] launch_valid_s7;
  reg [TILE_DIM*TILE_BITS-1:0] launch_pool_s7;
  reg [          TILE_DIM-1:0] launch_cpool_s7;
  reg [  TILE_DIM*VC_BITS-1:0] launch_vc_s7;

  generate
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_launch
      wire [TILE_BITS-1:0] pool_index;

      assign pool_index = launch_pool[j*TILE_BITS+:TILE_BITS];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          launch_valid_s7[j] <= 1'b0;
          launch_pool_s7[j*TILE_BITS+:TILE_BITS] <= {TILE_BITS{1'b0}};
          launch_cpool_s7[j] <= 1'b0;
          launch_vc_s7[j*VC_BITS+:VC_BITS] <= {VC_BITS{1'b0}};
        end else begin
          launch_valid_s7[j] <= launch_valid[j];
          launch_pool_s7[j*TILE_BITS+:TILE_BITS] <= pool_index;
          launch_cpool_s7[j] <= launch_cpool[j];
          launch_vc_s7[j*VC_BITS+:VC_BITS] <= pop_queue[pool_index*VC_BITS+:VC_BITS];
        end
      end
    end
  endgenerate

  // column channel registers
  generate
    for (j = 0; j < TILE_DIM; j = j + 1) begin : g_column
      wire [TILE_BITS-1:0] pool_index;
      wire [SIDE_BITS-1:0] side;

      assign pool_index = launch_pool_s7[j*TILE_BITS+:TILE_BITS];
      assign side = pool_out_side[pool_index*SIDE_BITS+:SIDE_BITS];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          til_col_valid_s8[j] <= 1'b0;
          til_col_head_s8[j] <= 1'b0;
          til_col_tail_s8[j] <= 1'b0;
          til_col_stomp_s8[j] <= 1'b0;
          til_col_ql_s8[j*QL_BITS+:QL_BITS] <= {QL_BITS{1'b0}};
          til_col_pool_s8[j] <= 1'b0;
          til_col_inport_s8[j*PORT_BITS+:PORT_BITS] <= {PORT_BITS{1'b0}};
          til_col_invc_s8[j*VC_BITS+:VC_BITS] <= {VC_BITS{1'b0}};
        end else begin
          til_col_valid_s8[j] <= launch_valid_s7[j] && pool_out_valid[pool_index];
          til_col_head_s8[j] <= side[SIDE_HEAD];
          til_col_tail_s8[j] <= side[SIDE_TAIL];
          til_col_stomp_s8[j] <= side[SIDE_STOMP];
          til_col_ql_s8[j*QL_BITS+:QL_BITS] <= side[SIDE_QL_LSB+:QL_BITS];
          til_col_pool_s8[j] <= launch_cpool_s7[j];
          til_col_inport_s8[j*PORT_BITS+:PORT_BITS] <= first_inport | {{(PORT_BITS - TILE_BITS) {1'b0}}, pool_index};
          til_col_invc_s8[j*VC_BITS+:VC_BITS] <= launch_vc_s7[j*VC_BITS+:VC_BITS];
        end
      end

      // Flit data is not reset, because til_col_valid_s8 qualifies it.
      always @(posedge clk) begin
        til_col_data_s8[j*FLIT_BITS+:FLIT_BITS] <= pool_out_data[pool_index*FLIT_BITS+:FLIT_BITS];
      end
    end
  endgenerate

endmodule
