// Bound checker for the Valiant prefetch entry
module rvr_route_valiant_chk (
    clk,
    rst_n,
    rte_active_bank,
    rte_active_q,
    rte_pf_read,
    rte_pf_bank,
    rte_lkp_active_busy,
    rte_lkp_half,
    rte_pf_group,
    cfg_own_group,
    rte_pf_valid_q,
    rte_pf_bank_q,
    rte_pf_group_q,
    rte_pf_entry_q,
    rte_decide,
    rte_bank,
    rte_val_legal
);

  `include "rvr_defs.vh"

  input wire clk;
  input wire rst_n;
  input wire rte_active_bank;
  input wire rte_active_q;
  input wire rte_pf_read;
  input wire rte_pf_bank;
  input wire rte_lkp_active_busy;
  input wire rte_lkp_half;
  input wire [GROUP_IDX_BITS-1:0] rte_pf_group;
  input wire [GROUP_IDX_BITS-1:0] cfg_own_group;
  input wire rte_pf_valid_q;
  input wire rte_pf_bank_q;
  input wire [GROUP_IDX_BITS-1:0] rte_pf_group_q;
  input wire [GROUP_ENTRY_BITS-1:0] rte_pf_entry_q;
  input wire rte_decide;
  input wire rte_bank;
  input wire [CANDIDATES-1:0] rte_val_legal;

  // the prefetch never meets a lookup on one RAM of the active bank
  a_pf_no_conflict :
  assert property (@(posedge clk) disable iff (!rst_n) rte_pf_read |->
      !(rte_lkp_active_busy && rte_lkp_half == rte_pf_group[0]) &&
      rte_pf_bank == rte_active_bank);

  // our own group is never read, moved or not
  a_pf_not_own :
  assert property (@(posedge clk) disable iff (!rst_n) rte_pf_read |-> rte_pf_group != cfg_own_group);

  // under back-to-back lookups the entry is still refilled
  c_pf_beside_lookup :
  cover property (@(posedge clk) disable iff (!rst_n) rte_pf_read && rte_lkp_active_busy);

  // an entry from a bank that has stopped being active lives at most one cycle
  a_pf_bank_current :
  assert property (@(posedge clk) disable iff (!rst_n) rte_pf_valid_q |->
      rte_pf_bank_q == rte_active_q);

  a_pf_has_candidate :
  assert property (@(posedge clk) disable iff (!rst_n) rte_pf_valid_q |->
      rte_pf_entry_q[0*GCAND_BITS+GCAND_VALID_BIT] || rte_pf_entry_q[1*GCAND_BITS+GCAND_VALID_BIT] ||
      rte_pf_entry_q[2*GCAND_BITS+GCAND_VALID_BIT] || rte_pf_entry_q[3*GCAND_BITS+GCAND_VALID_BIT]);

  // one decision never mixes banks
  a_val_same_bank :
  assert property (@(posedge clk) disable iff (!rst_n) |rte_val_legal |->
      rte_decide && rte_pf_valid_q && rte_pf_bank_q == rte_bank);

  a_pf_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {rte_pf_valid_q, rte_pf_bank_q, rte_pf_group_q}
  ));

  c_pf_cleared_by_commit :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_pf_valid_q && rte_active_bank != rte_active_q ##1 !rte_pf_valid_q);

endmodule

bind rvr_route_valiant rvr_route_valiant_chk u_rvr_route_valiant_chk (.*);
