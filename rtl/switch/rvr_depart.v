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
  localparam integer INDEX_BITS = $clog2(COUNTERS);
  localparam [INDEX_BITS-1:0] VC_COUNT = VCS[INDEX_BITS-1:0];

  input wire clk;
  input wire rst_n;
  input wire [RADIX-1:0] out_dep_valid_q;
  input wire [RADIX*PORT_BITS-1:0] out_dep_inport_q;
  input wire [RADIX*VC_BITS-1:0] out_dep_invc_q;
  input wire [RADIX-1:0] out_dep_class0_q;
  output reg [COUNTERS*DEP_BITS-1:0] dep_all_q;
  output reg [COUNTERS*DEP_BITS-1:0] dep_c0_q;

  // column counts
  reg     [ PART_BITS-1:0] part_all  [0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [ PART_BITS-1:0] part_c0   [0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [ PART_BITS-1:0] part_all_q[0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [ PART_BITS-1:0] part_c0_q [0:TILE_DIM-1] [0:COUNTERS-1];
  reg     [  DEP_BITS-1:0] sum_all   [0:COUNTERS-1];
  reg     [  DEP_BITS-1:0] sum_c0    [0:COUNTERS-1];
  integer                  c;
  integer                  j;
  integer                  k;
  integer                  o;
  integer                  rc;
  integer                  rk;
  integer                  sc;
  integer                  sk;
  integer                  dk;
  reg     [INDEX_BITS-1:0] idx;

  always @(*) begin
    for (c = 0; c < TILE_DIM; c = c + 1) begin
      for (k = 0; k < COUNTERS; k = k + 1) begin
        part_all[c][k] = {PART_BITS{1'b0}};
        part_c0[c][k]  = {PART_BITS{1'b0}};
      end
      for (j = 0; j < TILE_DIM; j = j + 1) begin
        o = j * TILE_DIM + c;
        idx = {{(INDEX_BITS - PORT_BITS) {1'b0}}, out_dep_inport_q[o*PORT_BITS+:PORT_BITS]} * VC_COUNT
            + {{(INDEX_BITS - VC_BITS) {1'b0}}, out_dep_invc_q[o*VC_BITS+:VC_BITS]};
        if (out_dep_valid_q[o]) begin
          part_all[c][idx] = part_all[c][idx] + 1'b1;
          if (out_dep_class0_q[o]) begin
            part_c0[c][idx] = part_c0[c][idx] + 1'b1;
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
