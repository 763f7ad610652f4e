// Departure counts of one input port, per input VC, from the decoded notices of every output
module rvr_depart_port #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    dep_hit,
    dep_vc_hit,
    dep_class0,
    dep_all_q,
    dep_c0_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer PART_BITS = TILE_BITS + 1;

  input wire clk;
  input wire rst_n;
  input wire [RADIX-1:0] dep_hit;
  input wire [RADIX*VCS-1:0] dep_vc_hit;
  input wire [RADIX-1:0] dep_class0;
  output reg [VCS*DEP_BITS-1:0] dep_all_q;
  output reg [VCS*DEP_BITS-1:0] dep_c0_q;

  genvar c, h, v;
  generate
    for (v = 0; v < VCS; v = v + 1) begin : g_invc
      reg     [TILE_DIM*PART_BITS-1:0] part_all_q;
      reg     [TILE_DIM*PART_BITS-1:0] part_c0_q;
      reg     [          DEP_BITS-1:0] sum_all;
      reg     [          DEP_BITS-1:0] sum_c0;
      integer                          sc;

      // column counts
      for (c = 0; c < TILE_DIM; c = c + 1) begin : g_column
        wire    [ TILE_DIM-1:0] hit;
        wire    [ TILE_DIM-1:0] hit_c0;
        reg     [PART_BITS-1:0] count_all;
        reg     [PART_BITS-1:0] count_c0;
        integer                 b;

        for (h = 0; h < TILE_DIM; h = h + 1) begin : g_row
          localparam integer OUT = h * TILE_DIM + c;
          assign hit[h] = dep_hit[OUT] && dep_vc_hit[OUT*VCS+v];
          assign hit_c0[h] = hit[h] && dep_class0[OUT];
        end

        always @(*) begin
          count_all = {PART_BITS{1'b0}};
          count_c0  = {PART_BITS{1'b0}};
          for (b = 0; b < TILE_DIM; b = b + 1) begin
            count_all = count_all + {{(PART_BITS - 1) {1'b0}}, hit[b]};
            count_c0  = count_c0 + {{(PART_BITS - 1) {1'b0}}, hit_c0[b]};
          end
        end

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            part_all_q[c*PART_BITS+:PART_BITS] <= {PART_BITS{1'b0}};
            part_c0_q[c*PART_BITS+:PART_BITS]  <= {PART_BITS{1'b0}};
          end else begin
            part_all_q[c*PART_BITS+:PART_BITS] <= count_all;
            part_c0_q[c*PART_BITS+:PART_BITS]  <= count_c0;
          end
        end
      end

      // sum over the columns
      always @(*) begin
        sum_all = {DEP_BITS{1'b0}};
        sum_c0  = {DEP_BITS{1'b0}};
        for (sc = 0; sc < TILE_DIM; sc = sc + 1) begin
          sum_all = sum_all + {{(DEP_BITS - PART_BITS) {1'b0}}, part_all_q[sc*PART_BITS+:PART_BITS]};
          sum_c0 = sum_c0 + {{(DEP_BITS - PART_BITS) {1'b0}}, part_c0_q[sc*PART_BITS+:PART_BITS]};
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dep_all_q[v*DEP_BITS+:DEP_BITS] <= {DEP_BITS{1'b0}};
          dep_c0_q[v*DEP_BITS+:DEP_BITS]  <= {DEP_BITS{1'b0}};
        end else begin
          dep_all_q[v*DEP_BITS+:DEP_BITS] <= sum_all;
          dep_c0_q[v*DEP_BITS+:DEP_BITS]  <= sum_c0;
        end
      end
    end
  endgenerate

endmodule
