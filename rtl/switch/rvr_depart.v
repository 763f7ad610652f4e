// Departure notice network.
// Every output reports at most one departed packet per cycle, and the network counts
// the notices per input and input VC two clock edges later. The first stage counts,
// for every tile column of outputs, the notices of that column per input and VC, and
// the second stage adds the column counts, so any number of notices can meet on one
// input VC in one cycle and all are counted.
module rvr_depart #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    out_dep_valid_q,
    out_dep_inport_q,
    out_dep_invc_q,
    out_dep_class0_q,
    dep_all_q,
    dep_c0_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer PART_BITS = TILE_BITS + 1;
  localparam integer COUNTERS = RADIX * VCS;

  input wire clk;
  input wire rst_n;
  input wire [RADIX-1:0] out_dep_valid_q;
  input wire [RADIX*PORT_BITS-1:0] out_dep_inport_q;
  input wire [RADIX*VC_BITS-1:0] out_dep_invc_q;
  input wire [RADIX-1:0] out_dep_class0_q;
  output reg [COUNTERS*DEP_BITS-1:0] dep_all_q;
  output reg [COUNTERS*DEP_BITS-1:0] dep_c0_q;

  // Every notice is decoded to one bit per input and one per VC, and each counter adds
  // its own bits in a block of its own. One procedural loop over all counters, indexed
  // by the notice, would chain a read-modify-write of the whole array per output and
  // takes the synthesis front end far too long at radix 64.
  wire [RADIX-1:0] port_hit[0:RADIX-1];
  wire [  VCS-1:0] vc_hit  [0:RADIX-1];

  genvar g, h, c, p, v;
  generate
    for (g = 0; g < RADIX; g = g + 1) begin : g_decode
      for (h = 0; h < RADIX; h = h + 1) begin : g_port
        localparam [PORT_BITS-1:0] INPORT = h;
        assign port_hit[g][h] = out_dep_valid_q[g] && (out_dep_inport_q[g*PORT_BITS+:PORT_BITS] == INPORT);
      end
      for (h = 0; h < VCS; h = h + 1) begin : g_vc
        localparam [VC_BITS-1:0] INVC = h;
        assign vc_hit[g][h] = (out_dep_invc_q[g*VC_BITS+:VC_BITS] == INVC);
      end
    end

    for (p = 0; p < RADIX; p = p + 1) begin : g_inport
      for (v = 0; v < VCS; v = v + 1) begin : g_invc
        localparam integer IDX = p * VCS + v;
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
            assign hit[h] = port_hit[h*TILE_DIM+c][p] && vc_hit[h*TILE_DIM+c][v];
            assign hit_c0[h] = hit[h] && out_dep_class0_q[h*TILE_DIM+c];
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
            dep_all_q[IDX*DEP_BITS+:DEP_BITS] <= {DEP_BITS{1'b0}};
            dep_c0_q[IDX*DEP_BITS+:DEP_BITS]  <= {DEP_BITS{1'b0}};
          end else begin
            dep_all_q[IDX*DEP_BITS+:DEP_BITS] <= sum_all;
            dep_c0_q[IDX*DEP_BITS+:DEP_BITS]  <= sum_c0;
          end
        end
      end
    end
  endgenerate

endmodule
