// Proved row lane gate of the input lists, restated for simulation
module rvr_fv_inport_lane_chk #(
    parameter int VCS = 12,
    parameter int TILE_DIM = 2,
    parameter int TILE_BITS = 1,
    parameter int VC_BITS = 4,
    parameter int LEVEL_BITS = 2,
    parameter int CLASS_BITS = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [VCS*(TILE_DIM+1)-1:0] lst_open,
    input logic [VCS*(TILE_DIM+1)*TILE_BITS-1:0] lst_col,
    input logic lst_rd_hold,
    input logic lst_out_valid_s5,
    input logic lst_out_head_s5,
    input logic lst_out_tail_s5,
    input logic [TILE_BITS-1:0] lst_out_col_s5,
    input logic [TILE_BITS-1:0] lst_out_orow_s5,
    input logic [VC_BITS-1:0] lst_out_vc_s5,
    input logic [LEVEL_BITS-1:0] lst_out_level_s5,
    input logic [CLASS_BITS-1:0] lst_out_class_s5
);

  localparam int C0_BASE = VCS * TILE_DIM;
  localparam int LANES = (1 << VC_BITS) * (1 << TILE_BITS);
  localparam int KEY_BITS = TILE_BITS + LEVEL_BITS + CLASS_BITS;

  // flits leaving the read register, in row bus order
  wire sent = lst_out_valid_s5 && !lst_rd_hold;
  wire [VC_BITS+TILE_BITS-1:0] lane = {lst_out_vc_s5, lst_out_col_s5};
  wire [KEY_BITS-1:0] key = {lst_out_orow_s5, lst_out_level_s5, lst_out_class_s5};
  logic [LANES-1:0] open_q;
  logic [KEY_BITS-1:0] key_q[LANES];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= '0;
    end else if (sent) begin
      open_q[lane] <= !lst_out_tail_s5;
    end
  end

  always_ff @(posedge clk) begin
    if (sent && lst_out_head_s5) key_q[lane] <= key;
  end

  a_fv_lane_header :
  assert property (@(posedge clk) disable iff (!rst_n) sent && lst_out_head_s5 |-> !open_q[lane]);
  a_fv_lane_body :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent && !lst_out_head_s5 |-> open_q[lane] && key_q[lane] == key);

  // one open list per VC and column
  genvar v;
  genvar c;
  generate
    for (v = 0; v < VCS; v++) begin : g_vc
      for (c = 0; c < TILE_DIM; c++) begin : g_col
        a_fv_lane_gate :
        assert property (@(posedge clk) disable iff (!rst_n)
            !(lst_open[v*TILE_DIM+c] && lst_open[C0_BASE+v] &&
              lst_col[(C0_BASE+v)*TILE_BITS+:TILE_BITS] == c));
      end
    end
  endgenerate

endmodule

bind rvr_inport_lists rvr_fv_inport_lane_chk #(
    .VCS       (VCS),
    .TILE_DIM  (TILE_DIM),
    .TILE_BITS (TILE_BITS),
    .VC_BITS   (VC_BITS),
    .LEVEL_BITS(RW_PHASE_BITS),
    .CLASS_BITS(HDR_CLASS_BITS)
) u_fv_lane_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .lst_open        (lst_open),
    .lst_col         (lst_col),
    .lst_rd_hold     (lst_rd_hold),
    .lst_out_valid_s5(lst_out_valid_s5),
    .lst_out_head_s5 (lst_out_head_s5),
    .lst_out_tail_s5 (lst_out_tail_s5),
    .lst_out_col_s5  (lst_out_col_s5),
    .lst_out_orow_s5 (lst_out_orow_s5),
    .lst_out_vc_s5   (lst_out_vc_s5),
    .lst_out_level_s5(lst_out_level_s5),
    .lst_out_class_s5(lst_out_class_s5)
);
