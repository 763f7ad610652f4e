// Least-cost legal candidate of one set, ties to the first in circular order from the hash slot
module rvr_route_least (
    rte_least_legal,
    rte_least_cost,
    rte_least_hash,
    rte_least_found,
    rte_least_index,
    rte_least_min
);

  `include "rvr_defs.vh"

  localparam integer CAND_IDX_BITS = $clog2(CANDIDATES);
  localparam [COST_BITS-1:0] COST_NONE = {COST_BITS{1'b1}};

  input wire [CANDIDATES-1:0] rte_least_legal;
  input wire [CANDIDATES*COST_BITS-1:0] rte_least_cost;
  input wire [CAND_IDX_BITS-1:0] rte_least_hash;
  output wire rte_least_found;
  output reg [CAND_IDX_BITS-1:0] rte_least_index;
  output reg [COST_BITS-1:0] rte_least_min;

  // rotate so the hash slot comes first; an illegal candidate costs COST_NONE
  reg [CANDIDATES*COST_BITS-1:0] rte_rotated;
  reg [CAND_IDX_BITS-1:0] rte_slot;
  integer i;

  always @(*) begin
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      rte_slot = i[CAND_IDX_BITS-1:0] + rte_least_hash;
      rte_rotated[i*COST_BITS+:COST_BITS] = rte_least_legal[rte_slot] ?
          rte_least_cost[rte_slot*COST_BITS+:COST_BITS] : COST_NONE;
    end
  end

  // two-level tree, the earlier side wins ties
  wire [COST_BITS-1:0] rte_cost0 = rte_rotated[0*COST_BITS+:COST_BITS];
  wire [COST_BITS-1:0] rte_cost1 = rte_rotated[1*COST_BITS+:COST_BITS];
  wire [COST_BITS-1:0] rte_cost2 = rte_rotated[2*COST_BITS+:COST_BITS];
  wire [COST_BITS-1:0] rte_cost3 = rte_rotated[3*COST_BITS+:COST_BITS];
  wire rte_take1 = (rte_cost1 < rte_cost0);
  wire rte_take3 = (rte_cost3 < rte_cost2);
  wire [COST_BITS-1:0] rte_low01 = rte_take1 ? rte_cost1 : rte_cost0;
  wire [COST_BITS-1:0] rte_low23 = rte_take3 ? rte_cost3 : rte_cost2;
  wire rte_take23 = (rte_low23 < rte_low01);
  reg [CAND_IDX_BITS-1:0] rte_offset;

  always @(*) begin
    if (rte_take23) rte_offset = rte_take3 ? 2'd3 : 2'd2;
    else rte_offset = rte_take1 ? 2'd1 : 2'd0;
  end

  always @(*) begin
    rte_least_index = rte_least_hash + rte_offset;
    rte_least_min   = rte_take23 ? rte_low23 : rte_low01;
  end

  assign rte_least_found = |rte_least_legal;

endmodule
