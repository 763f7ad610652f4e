// Bound checker for the adaptive choice inside rvr_route
module rvr_route_adapt_chk (
    clk,
    rst_n,
    rte_valid_s2,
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

  input wire clk;
  input wire rst_n;
  input wire rte_valid_s2;
  input wire [CANDIDATES-1:0] rte_cand_legal;
  input wire [CANDIDATES*COST_BITS-1:0] rte_cand_cost;
  input wire [CAND_IDX_BITS-1:0] rte_hash_s2;
  input wire [MODE_BITS-1:0] rte_mode_s2;
  input wire rte_decide_s2;
  input wire rte_val_found_s2;
  input wire [CAND_IDX_BITS-1:0] rte_val_index_s2;
  input wire [THRESH_BITS-1:0] rte_val_thresh_s2;
  input wire rte_sel_found;
  input wire rte_sel_valiant;
  input wire [CAND_IDX_BITS-1:0] rte_sel_index;

  function automatic int cost_of(int k);
    return int'(rte_cand_cost[k*COST_BITS+:COST_BITS]);
  endfunction

  // least legal cost, and whether an earlier candidate from the hash slot ties with the pick
  logic [COST_BITS:0] least_cost;
  logic earlier_tie;
  logic cheaper_exists;
  int offset;
  int slot;

  always_comb begin
    least_cost = {(COST_BITS + 1) {1'b1}};
    for (int k = 0; k < CANDIDATES; k++) begin
      if (rte_cand_legal[k] && cost_of(k) < int'(least_cost)) least_cost = (COST_BITS + 1)'(cost_of(k));
    end
    cheaper_exists = rte_sel_found && !rte_sel_valiant &&
        (cost_of(int'(rte_sel_index)) != int'(least_cost));
    earlier_tie = 1'b0;
    offset = (int'(rte_sel_index) - int'(rte_hash_s2) + CANDIDATES) % CANDIDATES;
    for (int i = 0; i < CANDIDATES; i++) begin
      slot = (int'(rte_hash_s2) + i) % CANDIDATES;
      if (i < offset && rte_cand_legal[slot] && cost_of(slot) == int'(least_cost)) begin
        earlier_tie = 1'b1;
      end
    end
  end

  wire min_found = |rte_cand_legal;
  wire [THRESH_BITS-1:0] least_wide = THRESH_BITS'(least_cost);

  a_found :
  assert property (@(posedge clk) disable iff (!rst_n) rte_valid_s2 |->
      rte_sel_found == (min_found || rte_sel_valiant));

  a_valiant_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) rte_valid_s2 && rte_sel_valiant |->
      rte_decide_s2 && rte_val_found_s2 && rte_sel_index == rte_val_index_s2);

  a_minimal_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_sel_found && !rte_sel_valiant |-> rte_cand_legal[rte_sel_index]);

  a_least_cost :
  assert property (@(posedge clk) disable iff (!rst_n) rte_valid_s2 |-> !cheaper_exists);

  a_tie_from_hash :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_sel_found && !rte_sel_valiant |-> !earlier_tie);

  a_deterministic_uncosted :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_mode_s2 == MODE_DETERMINISTIC |-> rte_cand_cost == '0 && !rte_decide_s2);

  a_ugal_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_decide_s2 && rte_mode_s2 == MODE_UGAL && rte_val_found_s2 |->
      rte_sel_valiant == (!min_found || least_wide > rte_val_thresh_s2));

  a_valiant_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_decide_s2 && rte_mode_s2 == MODE_VALIANT |->
      rte_sel_valiant == rte_val_found_s2);

  c_ugal_nonmin :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_mode_s2 == MODE_UGAL && rte_sel_valiant && min_found);
  c_ugal_minimal :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_decide_s2 && rte_mode_s2 == MODE_UGAL && rte_val_found_s2 &&
      !rte_sel_valiant);
  c_tie :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_valid_s2 && rte_mode_s2 != MODE_DETERMINISTIC && $countones(rte_cand_legal) > 1 &&
      rte_sel_index != rte_hash_s2);

endmodule

bind rvr_route rvr_route_adapt_chk u_rvr_route_adapt_chk (.*);
