// at most one open packet per VC and column on the row lane, and every body flit of
// that packet's own output row, class and level
module rvr_inport_lane_chk #(
    parameter int COL_BITS = 3,
    parameter int VC_BITS = 4,
    parameter int LEVEL_BITS = 2,
    parameter int CLASS_BITS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic inp_row_valid_s6,
    input logic inp_row_head_s6,
    input logic inp_row_tail_s6,
    input logic [COL_BITS-1:0] inp_row_col_s6,
    input logic [COL_BITS-1:0] inp_row_orow_s6,
    input logic [VC_BITS-1:0] inp_row_vc_s6,
    input logic [LEVEL_BITS-1:0] inp_row_level_s6,
    input logic [CLASS_BITS-1:0] inp_row_class_s6
);

  localparam int LANES = (1 << VC_BITS) * (1 << COL_BITS);
  localparam int KEY_BITS = COL_BITS + LEVEL_BITS + CLASS_BITS;

  logic [LANES-1:0] open_q;
  logic [KEY_BITS-1:0] key_q[LANES];
  wire [COL_BITS+VC_BITS-1:0] lane = {inp_row_vc_s6, inp_row_col_s6};
  wire [KEY_BITS-1:0] key = {inp_row_orow_s6, inp_row_level_s6, inp_row_class_s6};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (inp_row_valid_s6) begin
      open_q[lane] <= !inp_row_tail_s6;
    end
  end

  always_ff @(posedge clk) begin
    if (inp_row_valid_s6 && inp_row_head_s6) key_q[lane] <= key;
  end

  a_lane_header_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    inp_row_valid_s6 && inp_row_head_s6 |-> !open_q[lane]);
  a_lane_body_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    inp_row_valid_s6 && !inp_row_head_s6 |-> open_q[lane]);
  a_lane_body_same_packet :
  assert property (@(posedge clk) disable iff (!rst_n)
    inp_row_valid_s6 && !inp_row_head_s6 && open_q[lane] |-> key_q[lane] == key);
endmodule

bind rvr_inport rvr_inport_lane_chk #(
    .COL_BITS  (TILE_BITS),
    .VC_BITS   (VC_BITS),
    .LEVEL_BITS(RW_PHASE_BITS),
    .CLASS_BITS(HDR_CLASS_BITS)
) u_lane_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .inp_row_valid_s6(inp_row_valid_s6),
    .inp_row_head_s6 (inp_row_head_s6),
    .inp_row_tail_s6 (inp_row_tail_s6),
    .inp_row_col_s6  (inp_row_col_s6),
    .inp_row_orow_s6 (inp_row_orow_s6),
    .inp_row_vc_s6   (inp_row_vc_s6),
    .inp_row_level_s6(inp_row_level_s6),
    .inp_row_class_s6(inp_row_class_s6)
);
