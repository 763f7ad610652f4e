// Adaptive selection for one route decision, in the second route cycle. The least-cost
// legal minimal candidate is found from the hash slot; at a source decision it is then
// weighed against the best Valiant candidate, found a cycle earlier, by the class mode:
// UGAL goes non-minimal when the minimal cost exceeds the registered 2*V + bias, and
// Valiant mode goes non-minimal whenever a legal Valiant candidate exists.
module rvr_route_adapt (
    rte_cand_legal,
    rte_cand_cost,
    rte_hash_s2,
    rte_mode_s2,
    rte_decide_s2,
    rte_val_found_s2,
    rte_val_index_s2,
    rte_val_thresh_s2,
    rte_sel_found,
    rte_sel_valiant,
    rte_sel_index
);

  `include "rvr_defs.vh"

  localparam integer CAND_IDX_BITS = $clog2(CANDIDATES);

  // minimal candidates, filtered and costed
  input wire [CANDIDATES-1:0] rte_cand_legal;
  input wire [CANDIDATES*COST_BITS-1:0] rte_cand_cost;
  input wire [CAND_IDX_BITS-1:0] rte_hash_s2;

  // decision context and Valiant summary from the first cycle
  input wire [MODE_BITS-1:0] rte_mode_s2;
  input wire rte_decide_s2;
  input wire rte_val_found_s2;
  input wire [CAND_IDX_BITS-1:0] rte_val_index_s2;
  input wire [THRESH_BITS-1:0] rte_val_thresh_s2;

  output wire rte_sel_found;
  output wire rte_sel_valiant;
  output wire [CAND_IDX_BITS-1:0] rte_sel_index;

  // least-cost minimal candidate
  wire rte_min_found;
  wire [CAND_IDX_BITS-1:0] rte_min_index;
  wire [COST_BITS-1:0] rte_min_cost;

  rvr_route_least u_least (
      .rte_least_legal(rte_cand_legal),
      .rte_least_cost (rte_cand_cost),
      .rte_least_hash (rte_hash_s2),
      .rte_least_found(rte_min_found),
      .rte_least_index(rte_min_index),
      .rte_least_min  (rte_min_cost)
  );

  // minimal or Valiant
  wire [THRESH_BITS-1:0] rte_min_wide = {{(THRESH_BITS - COST_BITS) {1'b0}}, rte_min_cost};
  wire rte_ugal_far = !rte_min_found || (rte_min_wide > rte_val_thresh_s2);
  reg rte_go_valiant;

  always @(*) begin
    case (rte_mode_s2)
      MODE_UGAL: rte_go_valiant = rte_ugal_far;
      MODE_VALIANT: rte_go_valiant = 1'b1;
      default: rte_go_valiant = 1'b0;
    endcase
  end

  assign rte_sel_valiant = rte_decide_s2 && rte_val_found_s2 && rte_go_valiant;
  assign rte_sel_found   = rte_min_found || rte_sel_valiant;
  assign rte_sel_index   = rte_sel_valiant ? rte_val_index_s2 : rte_min_index;

endmodule
