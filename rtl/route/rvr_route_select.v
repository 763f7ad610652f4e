// Deterministic choice among the legal candidates of one route decision
module rvr_route_select (
    rte_cand_legal,
    rte_hash_s2,
    rte_sel_found,
    rte_sel_index
);

  `include "rvr_defs.vh"

  localparam integer CAND_IDX_BITS = $clog2(CANDIDATES);

  input wire [CANDIDATES-1:0] rte_cand_legal;
  input wire [CAND_IDX_BITS-1:0] rte_hash_s2;
  output wire rte_sel_found;
  output reg [CAND_IDX_BITS-1:0] rte_sel_index;

  // rotate so the hash slot comes first
  reg [CANDIDATES-1:0] rte_rotated;
  reg [CAND_IDX_BITS-1:0] rte_slot;
  reg [CAND_IDX_BITS-1:0] rte_offset;
  integer i;
  integer j;

  always @(*) begin
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      rte_slot = i[CAND_IDX_BITS-1:0] + rte_hash_s2;
      rte_rotated[i] = rte_cand_legal[rte_slot];
    end
  end

  // first legal slot in circular order
  always @(*) begin
    rte_offset = {CAND_IDX_BITS{1'b0}};
    for (j = CANDIDATES - 1; j >= 0; j = j - 1) begin
      if (rte_rotated[j]) rte_offset = j[CAND_IDX_BITS-1:0];
    end
  end

  always @(*) begin
    rte_sel_index = rte_hash_s2 + rte_offset;
  end

  assign rte_sel_found = |rte_cand_legal;

endmodule
