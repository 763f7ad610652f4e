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
  // its bits with constant indices. Indexing the counters by the notice instead would
  // chain one read-modify-write of the whole array per output.
  wire    [    RADIX-1:0] port_hit  [   0:RADIX-1];
  wire    [      VCS-1:0] vc_hit    [   0:RADIX-1];
  reg     [PART_BITS-1:0] part_all  [0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [PART_BITS-1:0] part_c0   [0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [PART_BITS-1:0] part_all_q[0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [PART_BITS-1:0] part_c0_q [0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [ DEP_BITS-1:0] sum_all   [0:COUNTERS-1];
  reg     [ DEP_BITS-1:0] sum_c0    [0:COUNTERS-1];
  reg                     hit;
  integer                 c;
  integer                 j;
  integer                 p;
  integer                 v;
  integer                 rc;
  integer                 rk;
  integer                 sc;
  integer                 sk;
  integer                 dk;

  genvar g, h;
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
  endgenerate

  // column counts
  always @(*) begin
    for (c = 0; c < TILE_DIM; c = c + 1) begin
      for (p = 0; p < RADIX; p = p + 1) begin
        for (v = 0; v < VCS; v = v + 1) begin
          part_all[c][p*VCS+v] = {PART_BITS{1'b0}};
          part_c0[c][p*VCS+v]  = {PART_BITS{1'b0}};
          for (j = 0; j < TILE_DIM; j = j + 1) begin
            hit = port_hit[j*TILE_DIM+c][p] && vc_hit[j*TILE_DIM+c][v];
            part_all[c][p*VCS+v] = part_all[c][p*VCS+v] + {{(PART_BITS - 1) {1'b0}}, hit};
            part_c0[c][p*VCS+v] = part_c0[c][p*VCS+v]
                + {{(PART_BITS - 1) {1'b0}}, hit && out_dep_class0_q[j*TILE_DIM+c]};
          end
        end
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (rc = 0; rc < TILE_DIM; rc = rc + 1) begin
        for (rk = 0; rk < COUNTERS; rk = rk + 1) begin
          part_all_q[rc][rk] <= {PART_BITS{1'b0}};
          part_c0_q[rc][rk]  <= {PART_BITS{1'b0}};
        end
      end
    end else begin
      for (rc = 0; rc < TILE_DIM; rc = rc + 1) begin
        for (rk = 0; rk < COUNTERS; rk = rk + 1) begin
          part_all_q[rc][rk] <= part_all[rc][rk];
          part_c0_q[rc][rk]  <= part_c0[rc][rk];
        end
      end
    end
  end

  // sum over the columns
  always @(*) begin
    for (sk = 0; sk < COUNTERS; sk = sk + 1) begin
      sum_all[sk] = {DEP_BITS{1'b0}};
      sum_c0[sk]  = {DEP_BITS{1'b0}};
      for (sc = 0; sc < TILE_DIM; sc = sc + 1) begin
        sum_all[sk] = sum_all[sk] + {{(DEP_BITS - PART_BITS) {1'b0}}, part_all_q[sc][sk]};
        sum_c0[sk]  = sum_c0[sk] + {{(DEP_BITS - PART_BITS) {1'b0}}, part_c0_q[sc][sk]};
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dep_all_q <= {(COUNTERS * DEP_BITS) {1'b0}};
      dep_c0_q  <= {(COUNTERS * DEP_BITS) {1'b0}};
    end else begin
      for (dk = 0; dk < COUNTERS; dk = dk + 1) begin
        dep_all_q[dk*DEP_BITS+:DEP_BITS] <= sum_all[dk];
        dep_c0_q[dk*DEP_BITS+:DEP_BITS]  <= sum_c0[dk];
      end
    end
  end

endmodule
