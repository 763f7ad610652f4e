// Route lookup, escalation, adaptive selection and containment for one input port. In
// the first cycle a header picks its table bank and table, starts the group RAM read,
// works out the hop-limit and misroute checks and which outputs a hop could legally
// take, and costs the Valiant candidates of a source decision. In the second cycle the
// table entry is filtered and costed, one candidate is chosen by the class mode and the
// routing word is rewritten, so every header is answered exactly two cycles later. A
// class 0 header from another router is also checked against the other bank when that
// bank is not open, and rte_res_same_s3 is set for every drop and for every checked
// decision whose two banks do not name different ports.
module rvr_route #(
    parameter integer RADIX = 64
) (
    clk,
    rst_n,
    cfg_port_id,
    inp_rte_valid_s1,
    inp_rte_hdr_s1,
    inp_rte_reroute_s1,
    rte_res_valid_s3,
    rte_res_port_s3,
    rte_res_level_s3,
    rte_res_drop_s3,
    rte_res_reason_s3,
    rte_res_rw_s3,
    rte_res_version_s3,
    rte_res_same_s3,
    cfg_own_group,
    cfg_own_router,
    cfg_port_role,
    lnk_usable,
    lnk_off,
    lnk_version,
    cfg_hop_limit,
    cfg_bank_state,
    cfg_class_mode,
    cfg_class_bias,
    rte_occ_bc_q,
    rte_hint_bc_q,
    cfg_tbl_wr_valid,
    cfg_tbl_wr_sel,
    cfg_tbl_wr_bank,
    cfg_tbl_wr_index,
    cfg_tbl_wr_data,
    cfg_tbl_rd_valid,
    cfg_tbl_rd_sel,
    cfg_tbl_rd_bank,
    cfg_tbl_rd_index,
    rte_tbl_rd_valid_q,
    rte_tbl_rd_data_q,
    rte_init_done_q,
    rte_evt_valid_q,
    rte_evt_code_q
);

  `include "rvr_defs.vh"
  `include "rvr_radix.vh"

  localparam integer CAND_IDX_BITS = $clog2(CANDIDATES);
  localparam integer HOPS_BITS = RW_HOPS_BITS;

  input wire clk;
  input wire rst_n;
  input wire [PORT_BITS-1:0] cfg_port_id;

  // request
  input wire inp_rte_valid_s1;
  input wire [HDR_INV_BITS+HDR_RW_BITS-1:0] inp_rte_hdr_s1;
  input wire inp_rte_reroute_s1;

  // result
  output reg rte_res_valid_s3;
  output reg [PORT_BITS-1:0] rte_res_port_s3;
  output reg [RW_PHASE_BITS-1:0] rte_res_level_s3;
  output reg rte_res_drop_s3;
  output reg [EVT_BITS-1:0] rte_res_reason_s3;
  output reg [HDR_RW_BITS-1:0] rte_res_rw_s3;
  output reg [VERSION_BITS-1:0] rte_res_version_s3;
  output reg rte_res_same_s3;

  // configuration
  input wire [GROUP_IDX_BITS-1:0] cfg_own_group;
  input wire [LOCAL_IDX_BITS-1:0] cfg_own_router;
  input wire [RADIX*ROLE_BITS-1:0] cfg_port_role;
  input wire [RADIX-1:0] lnk_usable;
  input wire [RADIX-1:0] lnk_off;
  input wire [VERSION_BITS-1:0] lnk_version;
  input wire [RW_HOPS_BITS-1:0] cfg_hop_limit;
  input wire [BANKS*BANK_STATE_BITS-1:0] cfg_bank_state;

  // adaptive selection
  input wire [CLASSES*MODE_BITS-1:0] cfg_class_mode;
  input wire [CLASSES*BIAS_BITS-1:0] cfg_class_bias;
  input wire [RADIX*OCC_VEC_BITS-1:0] rte_occ_bc_q;
  input wire [RADIX*HINT_VEC_BITS-1:0] rte_hint_bc_q;

  // tables
  input wire cfg_tbl_wr_valid;
  input wire [TBL_SEL_BITS-1:0] cfg_tbl_wr_sel;
  input wire cfg_tbl_wr_bank;
  input wire [GROUP_IDX_BITS-1:0] cfg_tbl_wr_index;
  input wire [TBL_DATA_BITS-1:0] cfg_tbl_wr_data;
  input wire cfg_tbl_rd_valid;
  input wire [TBL_SEL_BITS-1:0] cfg_tbl_rd_sel;
  input wire cfg_tbl_rd_bank;
  input wire [GROUP_IDX_BITS-1:0] cfg_tbl_rd_index;
  output wire rte_tbl_rd_valid_q;
  output wire [TBL_DATA_BITS-1:0] rte_tbl_rd_data_q;
  output wire rte_init_done_q;

  // events
  output reg rte_evt_valid_q;
  output reg [EVT_BITS-1:0] rte_evt_code_q;

  // header fields
  wire [HDR_GROUP_BITS-1:0] rte_dest_group = inp_rte_hdr_s1[HDR_GROUP_LSB+:HDR_GROUP_BITS];
  wire [HDR_ROUTER_BITS-1:0] rte_dest_router = inp_rte_hdr_s1[HDR_ROUTER_LSB+:HDR_ROUTER_BITS];
  wire [HDR_TERM_BITS-1:0] rte_dest_terminal = inp_rte_hdr_s1[HDR_TERM_LSB+:HDR_TERM_BITS];
  wire [HDR_DEST_BITS-1:0] rte_dest = inp_rte_hdr_s1[HDR_DEST_LSB+:HDR_DEST_BITS];
  wire [HDR_RW_BITS-1:0] rte_rw = inp_rte_hdr_s1[HDR_RW_LSB+:HDR_RW_BITS];
  wire [RW_PHASE_BITS-1:0] rte_phase = rte_rw[RW_PHASE_LSB+:RW_PHASE_BITS];
  wire rte_local = rte_rw[RW_LOCAL_BIT];
  wire rte_nonmin = rte_rw[RW_NONMIN_BIT];
  wire [RW_VGROUP_BITS-1:0] rte_vgroup = rte_rw[RW_VGROUP_LSB+:RW_VGROUP_BITS];
  wire rte_epoch = rte_rw[RW_EPOCH_BIT];
  wire [HOPS_BITS-1:0] rte_hops = rte_rw[RW_HOPS_LSB+:HOPS_BITS];
  wire [HDR_CLASS_BITS-1:0] rte_class = inp_rte_hdr_s1[HDR_CLASS_LSB+:HDR_CLASS_BITS];

  // bank: terminal inputs stamp the active bank, an open epoch bank is re-stamped
  wire [ROLE_BITS-1:0] rte_own_role = cfg_port_role[cfg_port_id*ROLE_BITS+:ROLE_BITS];
  wire [BANK_STATE_BITS-1:0] rte_state0 = cfg_bank_state[0+:BANK_STATE_BITS];
  wire [BANK_STATE_BITS-1:0] rte_state1 = cfg_bank_state[BANK_STATE_BITS+:BANK_STATE_BITS];
  wire rte_active_bank = (rte_state1 == BANK_ACTIVE);
  wire rte_epoch_open = ((rte_epoch ? rte_state1 : rte_state0) == BANK_OPEN);
  wire rte_from_terminal = (rte_own_role == ROLE_TERMINAL);
  wire rte_use_active = rte_from_terminal || rte_epoch_open;
  wire rte_bank = rte_use_active ? rte_active_bank : rte_epoch;
  wire rte_restamp = !rte_from_terminal && rte_epoch_open && !inp_rte_reroute_s1;

  // bank check of a class 0 header from another router
  wire rte_other_open = ((rte_bank ? rte_state0 : rte_state1) == BANK_OPEN);
  wire rte_check = inp_rte_valid_s1 && (rte_class == 2'd0) && !rte_from_terminal && !rte_other_open;

  // target group and table
  wire rte_valiant_phase = rte_nonmin && (rte_phase == PHASE_SOURCE);
  wire [GROUP_IDX_BITS-1:0] rte_target_group = rte_valiant_phase ? rte_vgroup : rte_dest_group;
  wire rte_target_own = (rte_target_group == cfg_own_group);
  wire rte_router_own = (rte_dest_router == cfg_own_router);
  wire rte_dest_own = (rte_dest_group == cfg_own_group) && rte_router_own;
  reg [TBL_SEL_BITS-1:0] rte_table;

  always @(*) begin
    if (!rte_target_own) rte_table = TBL_GROUP;
    else if (!rte_router_own) rte_table = TBL_ROUTER;
    else rte_table = TBL_TERMINAL;
  end

  wire rte_lkp_valid = inp_rte_valid_s1;
  wire rte_lkp_group_valid = inp_rte_valid_s1 && rte_init_done_q && (rte_table == TBL_GROUP);

  // containment checks that need only the header
  wire rte_valiant_own =
      rte_nonmin && (rte_phase == PHASE_ONE_GLOBAL) && (rte_vgroup == cfg_own_group);
  wire rte_hop_fail = !inp_rte_reroute_s1 && (rte_hops > cfg_hop_limit);
  wire rte_misroute = !inp_rte_reroute_s1 && (rte_own_role == ROLE_GLOBAL) &&
      (rte_dest_group != cfg_own_group) && !rte_valiant_own;

  // destination hash, XOR fold to a candidate index
  reg [CAND_IDX_BITS-1:0] rte_hash;
  integer f;

  always @(*) begin
    rte_hash = {CAND_IDX_BITS{1'b0}};
    for (f = 0; f < HDR_DEST_BITS; f = f + CAND_IDX_BITS) begin
      rte_hash = rte_hash ^ rte_dest[f+:CAND_IDX_BITS];
    end
  end

  // escalation per hop type, then per output
  wire rte_local_ok = !rte_local;
  wire rte_global_ok = rte_nonmin ? (rte_phase < PHASE_TWO_GLOBAL) : (rte_phase < PHASE_ONE_GLOBAL);
  wire rte_terminal_ok = rte_dest_own;
  wire [RADIX-1:0] rte_hop_ok;

  genvar p;
  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_port
      wire [ROLE_BITS-1:0] rte_role = cfg_port_role[p*ROLE_BITS+:ROLE_BITS];
      assign rte_hop_ok[p] = lnk_usable[p] &&
          ((rte_role == ROLE_LOCAL && rte_local_ok) ||
           (rte_role == ROLE_GLOBAL && rte_global_ok) ||
           (rte_role == ROLE_TERMINAL && rte_terminal_ok));
    end
  endgenerate

  // class mode, sampled once per decision; class 0 is always deterministic
  wire [MODE_BITS-1:0] rte_mode = (rte_class == 2'd0) ? MODE_DETERMINISTIC :
      cfg_class_mode[rte_class*MODE_BITS+:MODE_BITS];
  wire [BIAS_BITS-1:0] rte_bias = cfg_class_bias[rte_class*BIAS_BITS+:BIAS_BITS];
  wire rte_mode_source = (rte_mode == MODE_UGAL) || (rte_mode == MODE_VALIANT);
  wire rte_decide = rte_from_terminal && (rte_phase == PHASE_SOURCE) && !rte_nonmin &&
      (rte_dest_group != cfg_own_group) && rte_mode_source;

  // occupancy of this packet's class at every output
  wire [RADIX*OCC_BITS-1:0] rte_occ_class;

  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_occ
      assign rte_occ_class[p*OCC_BITS+:OCC_BITS] =
          rte_occ_bc_q[p*OCC_VEC_BITS+rte_class*OCC_BITS+:OCC_BITS];
    end
  endgenerate

  // tables, read in the first cycle

  wire [GROUP_ENTRY_BITS-1:0] rte_group_entry_s2;
  wire [ROUTER_ENTRY_BITS-1:0] rte_router_entry_s2;
  wire [TERM_ENTRY_BITS-1:0] rte_term_entry_s2;
  wire [GROUP_ENTRY_BITS-1:0] rte_other_group_entry_s2;
  wire [ROUTER_ENTRY_BITS-1:0] rte_other_router_entry_s2;
  wire [TERM_ENTRY_BITS-1:0] rte_other_term_entry_s2;
  wire rte_pf_read;
  wire rte_pf_bank;
  wire [GROUP_IDX_BITS-1:0] rte_pf_group;
  wire [GROUP_ENTRY_BITS-1:0] rte_pf_entry;

  rvr_route_tables u_tables (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .rte_lkp_valid            (rte_lkp_valid),
      .rte_lkp_group_valid      (rte_lkp_group_valid),
      .rte_lkp_bank             (rte_bank),
      .rte_lkp_group            (rte_target_group),
      .rte_lkp_router           (rte_dest_router),
      .rte_lkp_terminal         (rte_dest_terminal),
      .rte_lkp_both             (rte_check),
      .rte_group_entry_s2       (rte_group_entry_s2),
      .rte_router_entry_s2      (rte_router_entry_s2),
      .rte_term_entry_s2        (rte_term_entry_s2),
      .rte_other_group_entry_s2 (rte_other_group_entry_s2),
      .rte_other_router_entry_s2(rte_other_router_entry_s2),
      .rte_other_term_entry_s2  (rte_other_term_entry_s2),
      .rte_pf_read              (rte_pf_read),
      .rte_pf_bank              (rte_pf_bank),
      .rte_pf_group             (rte_pf_group),
      .rte_pf_entry             (rte_pf_entry),
      .cfg_tbl_wr_valid         (cfg_tbl_wr_valid),
      .cfg_tbl_wr_sel           (cfg_tbl_wr_sel),
      .cfg_tbl_wr_bank          (cfg_tbl_wr_bank),
      .cfg_tbl_wr_index         (cfg_tbl_wr_index),
      .cfg_tbl_wr_data          (cfg_tbl_wr_data),
      .cfg_tbl_rd_valid         (cfg_tbl_rd_valid),
      .cfg_tbl_rd_sel           (cfg_tbl_rd_sel),
      .cfg_tbl_rd_bank          (cfg_tbl_rd_bank),
      .cfg_tbl_rd_index         (cfg_tbl_rd_index),
      .rte_tbl_rd_valid_q       (rte_tbl_rd_valid_q),
      .rte_tbl_rd_data_q        (rte_tbl_rd_data_q),
      .rte_init_done_q          (rte_init_done_q)
  );

  // Valiant candidates of a source decision. A check reads both banks, the active one
  // included, so it keeps the prefetch off the lookup's half as well.
  wire rte_lkp_active_busy = rte_lkp_group_valid && (rte_bank == rte_active_bank || rte_check);
  wire rte_val_found_s2;
  wire [CAND_IDX_BITS-1:0] rte_val_index_s2;
  wire [THRESH_BITS-1:0] rte_val_thresh_s2;
  wire [PORT_BITS-1:0] rte_val_port_s2;
  wire [ROLE_BITS-1:0] rte_val_role_s2;
  wire [GROUP_IDX_BITS-1:0] rte_val_group_s2;

  rvr_route_valiant #(
      .RADIX(RADIX)
  ) u_valiant (
      .clk                (clk),
      .rst_n              (rst_n),
      .cfg_port_id        (cfg_port_id),
      .rte_init_done_q    (rte_init_done_q),
      .cfg_own_group      (cfg_own_group),
      .rte_active_bank    (rte_active_bank),
      .cfg_port_role      (cfg_port_role),
      .rte_lkp_active_busy(rte_lkp_active_busy),
      .rte_lkp_half       (rte_target_group[0]),
      .rte_pf_read        (rte_pf_read),
      .rte_pf_bank        (rte_pf_bank),
      .rte_pf_group       (rte_pf_group),
      .rte_pf_entry       (rte_pf_entry),
      .inp_rte_valid_s1   (inp_rte_valid_s1),
      .rte_decide         (rte_decide),
      .rte_bank           (rte_bank),
      .rte_dest_group     (rte_dest_group),
      .rte_hash           (rte_hash),
      .rte_bias           (rte_bias),
      .rte_hop_ok         (rte_hop_ok),
      .rte_occ_class      (rte_occ_class),
      .rte_hint_bc_q      (rte_hint_bc_q),
      .rte_val_found_s2   (rte_val_found_s2),
      .rte_val_index_s2   (rte_val_index_s2),
      .rte_val_thresh_s2  (rte_val_thresh_s2),
      .rte_val_port_s2    (rte_val_port_s2),
      .rte_val_role_s2    (rte_val_role_s2),
      .rte_val_group_s2   (rte_val_group_s2)
  );

  // second-cycle registers

  reg rte_valid_s2;
  reg rte_ready_s2;
  reg rte_reroute_s2;
  reg [MODE_BITS-1:0] rte_mode_s2;
  reg rte_decide_s2;
  reg [RADIX*OCC_BITS-1:0] rte_occ_s2;
  reg rte_restamp_s2;
  reg rte_check_s2;
  reg rte_hop_fail_s2;
  reg rte_misroute_s2;
  reg rte_bank_s2;
  reg [TBL_SEL_BITS-1:0] rte_table_s2;
  reg [CAND_IDX_BITS-1:0] rte_hash_s2;
  reg [RADIX-1:0] rte_hop_ok_s2;
  reg rte_local_ok_s2;
  reg rte_global_ok_s2;
  reg rte_terminal_ok_s2;
  reg [RADIX-1:0] rte_off_s2;
  reg [RADIX*ROLE_BITS-1:0] rte_role_s2;
  reg [RW_PHASE_BITS-1:0] rte_phase_s2;
  reg rte_local_s2;
  reg rte_nonmin_s2;
  reg [RW_VGROUP_BITS-1:0] rte_vgroup_s2;
  reg [HOPS_BITS-1:0] rte_hops_s2;
  reg [HOPS_BITS-1:0] rte_hops_next_s2;
  reg [RW_PHASE_BITS-1:0] rte_phase_next_s2;
  reg [VERSION_BITS-1:0] rte_version_s2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_valid_s2 <= 1'b0;
    end else begin
      rte_valid_s2 <= inp_rte_valid_s1;
    end
  end

  always @(posedge clk) begin
    if (inp_rte_valid_s1) begin
      rte_ready_s2 <= rte_init_done_q;
      rte_reroute_s2 <= inp_rte_reroute_s1;
      rte_mode_s2 <= rte_mode;
      rte_decide_s2 <= rte_decide;
      rte_occ_s2 <= rte_occ_class;
      rte_restamp_s2 <= rte_restamp;
      rte_check_s2 <= rte_check;
      rte_hop_fail_s2 <= rte_hop_fail;
      rte_misroute_s2 <= rte_misroute;
      rte_bank_s2 <= rte_bank;
      rte_table_s2 <= rte_table;
      rte_hash_s2 <= rte_hash;
      rte_hop_ok_s2 <= rte_hop_ok;
      rte_local_ok_s2 <= rte_local_ok;
      rte_global_ok_s2 <= rte_global_ok;
      rte_terminal_ok_s2 <= rte_terminal_ok;
      rte_off_s2 <= lnk_off;
      rte_role_s2 <= cfg_port_role;
      rte_phase_s2 <= rte_phase;
      rte_local_s2 <= rte_local;
      rte_nonmin_s2 <= rte_nonmin;
      rte_vgroup_s2 <= rte_vgroup;
      rte_hops_s2 <= rte_hops;
      rte_hops_next_s2 <= (&rte_hops) ? rte_hops : rte_hops + 1'b1;
      rte_phase_next_s2 <= rte_phase + 1'b1;
      rte_version_s2 <= lnk_version;
    end
  end

  // candidates of the table in use, filtered before the choice
  wire [CANDIDATES*PORT_BITS-1:0] rte_cand_port;
  wire [CANDIDATES*ROLE_BITS-1:0] rte_cand_role;
  wire [CANDIDATES-1:0] rte_cand_legal;
  wire [CANDIDATES-1:0] rte_cand_allowed;
  wire [CANDIDATES-1:0] rte_cand_off;
  wire [CANDIDATES-1:0] rte_cand_open;
  wire [CANDIDATES*COST_BITS-1:0] rte_cand_cost;
  wire rte_costed = (rte_mode_s2 != MODE_DETERMINISTIC);

  genvar k;
  generate
    for (k = 0; k < CANDIDATES; k = k + 1) begin : g_cand
      reg [PORT_ID_BITS-1:0] rte_port;
      reg rte_valid;
      wire [31:0] rte_port_wide;
      wire rte_in_range;
      wire [SLOT_BITS-1:0] rte_slot;
      wire [ROLE_BITS-1:0] rte_role;
      wire [OCC_BITS-1:0] rte_occ;
      wire [RW_HINT_BITS-1:0] rte_hint;
      wire rte_hinted;
      wire rte_hop_type_ok;

      // a terminal entry has the layout of one router-table candidate
      always @(*) begin
        case (rte_table_s2)
          TBL_GROUP: begin
            rte_port  = rte_group_entry_s2[k*GCAND_BITS+GCAND_PORT_LSB+:PORT_ID_BITS];
            rte_valid = rte_group_entry_s2[k*GCAND_BITS+GCAND_VALID_BIT];
          end
          TBL_ROUTER: begin
            rte_port  = rte_router_entry_s2[k*RCAND_BITS+:PORT_ID_BITS];
            rte_valid = rte_router_entry_s2[k*RCAND_BITS+RCAND_VALID_BIT];
          end
          default: begin
            rte_port  = rte_term_entry_s2[PORT_ID_BITS-1:0];
            rte_valid = (k == 0) && rte_term_entry_s2[RCAND_VALID_BIT];
          end
        endcase
      end

      assign rte_port_wide = {{(32 - PORT_ID_BITS) {1'b0}}, rte_port};
      assign rte_in_range = (rte_port_wide < RADIX);
      assign rte_cand_port[k*PORT_BITS+:PORT_BITS] = rte_port[PORT_BITS-1:0];
      assign rte_cand_role[k*ROLE_BITS+:ROLE_BITS] =
          rte_role_s2[rte_port[PORT_BITS-1:0]*ROLE_BITS+:ROLE_BITS];
      assign rte_role = rte_cand_role[k*ROLE_BITS+:ROLE_BITS];
      assign rte_cand_legal[k] = rte_ready_s2 && rte_valid && rte_in_range &&
          rte_hop_ok_s2[rte_port[PORT_BITS-1:0]];

      // Containment sorts the candidates that escalation allows, with or without a
      // usable link. A disabled role has no hop type and counts, because such a port is
      // always switched off. These bits sit beside the choice, not behind it.
      assign rte_hop_type_ok = (rte_role == ROLE_DISABLED) ||
          (rte_role == ROLE_LOCAL && rte_local_ok_s2) ||
          (rte_role == ROLE_GLOBAL && rte_global_ok_s2) ||
          (rte_role == ROLE_TERMINAL && rte_terminal_ok_s2);
      assign rte_cand_allowed[k] = rte_ready_s2 && rte_valid && rte_in_range && rte_hop_type_ok;
      assign rte_cand_off[k] = rte_cand_allowed[k] && rte_off_s2[rte_port[PORT_BITS-1:0]];
      assign rte_cand_open[k] = rte_cand_allowed[k] && !rte_off_s2[rte_port[PORT_BITS-1:0]];

      // cost: occupancy, plus the remote hint of a local hop toward another group
      assign rte_slot = rte_group_entry_s2[k*GCAND_BITS+GCAND_SLOT_LSB+:SLOT_BITS];
      assign rte_occ = rte_occ_s2[rte_port[PORT_BITS-1:0]*OCC_BITS+:OCC_BITS];
      assign rte_hint = rte_hint_bc_q[{rte_port[PORT_BITS-1:0], rte_slot}*RW_HINT_BITS+:RW_HINT_BITS];
      assign rte_hinted = (rte_table_s2 == TBL_GROUP) && (rte_role == ROLE_LOCAL);
      assign rte_cand_cost[k*COST_BITS+:COST_BITS] = !rte_costed ? {COST_BITS{1'b0}} :
          ({1'b0, rte_occ} + (rte_hinted ? {1'b0, rte_hint} : {COST_BITS{1'b0}}));
    end
  endgenerate

  // choice
  wire rte_sel_found;
  wire rte_sel_valiant;
  wire [CAND_IDX_BITS-1:0] rte_sel_index;

  rvr_route_adapt u_adapt (
      .rte_cand_legal   (rte_cand_legal),
      .rte_cand_cost    (rte_cand_cost),
      .rte_hash_s2      (rte_hash_s2),
      .rte_mode_s2      (rte_mode_s2),
      .rte_decide_s2    (rte_decide_s2),
      .rte_val_found_s2 (rte_val_found_s2),
      .rte_val_index_s2 (rte_val_index_s2),
      .rte_val_thresh_s2(rte_val_thresh_s2),
      .rte_sel_found    (rte_sel_found),
      .rte_sel_valiant  (rte_sel_valiant),
      .rte_sel_index    (rte_sel_index)
  );

  wire [PORT_BITS-1:0] rte_sel_port = rte_sel_valiant ? rte_val_port_s2 :
      rte_cand_port[rte_sel_index*PORT_BITS+:PORT_BITS];
  wire [ROLE_BITS-1:0] rte_sel_role = rte_sel_valiant ? rte_val_role_s2 :
      rte_cand_role[rte_sel_index*ROLE_BITS+:ROLE_BITS];

  // Bank check: each bank's candidates through the legal filter and a zero-cost copy of
  // the deterministic choice from the hash slot. The main copy equals the choice above
  // for class 0, which is never costed or Valiant, and keeps the compare beside the
  // cost tree rather than behind it.
  wire rte_main_found;
  wire [CAND_IDX_BITS-1:0] rte_main_index;
  wire [COST_BITS-1:0] rte_main_cost;

  rvr_route_least u_main_least (
      .rte_least_legal(rte_cand_legal),
      .rte_least_cost ({(CANDIDATES * COST_BITS) {1'b0}}),
      .rte_least_hash (rte_hash_s2),
      .rte_least_found(rte_main_found),
      .rte_least_index(rte_main_index),
      .rte_least_min  (rte_main_cost)
  );

  wire unused_main_cost = ^rte_main_cost;
  wire [PORT_BITS-1:0] rte_main_port = rte_cand_port[rte_main_index*PORT_BITS+:PORT_BITS];

  // the other bank's copy
  wire [CANDIDATES*PORT_BITS-1:0] rte_other_port;
  wire [CANDIDATES-1:0] rte_other_legal;

  generate
    for (k = 0; k < CANDIDATES; k = k + 1) begin : g_other
      reg [PORT_ID_BITS-1:0] rte_port;
      reg rte_valid;
      wire [31:0] rte_port_wide;

      always @(*) begin
        case (rte_table_s2)
          TBL_GROUP: begin
            rte_port  = rte_other_group_entry_s2[k*GCAND_BITS+GCAND_PORT_LSB+:PORT_ID_BITS];
            rte_valid = rte_other_group_entry_s2[k*GCAND_BITS+GCAND_VALID_BIT];
          end
          TBL_ROUTER: begin
            rte_port  = rte_other_router_entry_s2[k*RCAND_BITS+:PORT_ID_BITS];
            rte_valid = rte_other_router_entry_s2[k*RCAND_BITS+RCAND_VALID_BIT];
          end
          default: begin
            rte_port  = rte_other_term_entry_s2[PORT_ID_BITS-1:0];
            rte_valid = (k == 0) && rte_other_term_entry_s2[RCAND_VALID_BIT];
          end
        endcase
      end

      assign rte_port_wide = {{(32 - PORT_ID_BITS) {1'b0}}, rte_port};
      assign rte_other_port[k*PORT_BITS+:PORT_BITS] = rte_port[PORT_BITS-1:0];
      assign rte_other_legal[k] = rte_ready_s2 && rte_valid && (rte_port_wide < RADIX) &&
          rte_hop_ok_s2[rte_port[PORT_BITS-1:0]];
    end
  endgenerate

  wire rte_other_found;
  wire [CAND_IDX_BITS-1:0] rte_other_index;
  wire [COST_BITS-1:0] rte_other_cost;

  rvr_route_least u_other_least (
      .rte_least_legal(rte_other_legal),
      .rte_least_cost ({(CANDIDATES * COST_BITS) {1'b0}}),
      .rte_least_hash (rte_hash_s2),
      .rte_least_found(rte_other_found),
      .rte_least_index(rte_other_index),
      .rte_least_min  (rte_other_cost)
  );

  wire unused_other_cost = ^rte_other_cost;
  wire [PORT_BITS-1:0] rte_other_sel_port = rte_other_port[rte_other_index*PORT_BITS+:PORT_BITS];
  wire rte_ports_differ = rte_main_found && rte_other_found && (rte_main_port != rte_other_sel_port);

  // routing word for the next router
  reg [HDR_RW_BITS-1:0] rte_next_rw;

  always @(*) begin
    rte_next_rw = {HDR_RW_BITS{1'b0}};
    rte_next_rw[RW_PHASE_LSB+:RW_PHASE_BITS] = rte_phase_s2;
    rte_next_rw[RW_LOCAL_BIT] = rte_local_s2;
    rte_next_rw[RW_NONMIN_BIT] = rte_nonmin_s2 || rte_sel_valiant;
    rte_next_rw[RW_VGROUP_LSB+:RW_VGROUP_BITS] = rte_sel_valiant ? rte_val_group_s2 : rte_vgroup_s2;
    rte_next_rw[RW_EPOCH_BIT] = rte_bank_s2;
    rte_next_rw[RW_HOPS_LSB+:HOPS_BITS] = rte_hops_s2;
    case (rte_sel_role)
      ROLE_LOCAL: begin
        rte_next_rw[RW_LOCAL_BIT] = 1'b1;
        rte_next_rw[RW_HOPS_LSB+:HOPS_BITS] = rte_hops_next_s2;
      end
      ROLE_GLOBAL: begin
        rte_next_rw[RW_PHASE_LSB+:RW_PHASE_BITS] = rte_phase_next_s2;
        rte_next_rw[RW_LOCAL_BIT] = 1'b0;
        rte_next_rw[RW_HOPS_LSB+:HOPS_BITS] = rte_hops_next_s2;
      end
      default: ;
    endcase
  end

  // containment, hop limit first
  wire rte_only_off = (|rte_cand_off) && !(|rte_cand_open);
  reg rte_drop;
  reg [EVT_BITS-1:0] rte_reason;

  always @(*) begin
    rte_drop = 1'b1;
    if (rte_hop_fail_s2) rte_reason = EVT_DROP_HOPLIMIT;
    else if (rte_misroute_s2) rte_reason = EVT_DROP_MISROUTE;
    else if (!rte_sel_found && rte_only_off) rte_reason = EVT_DROP_DISABLED;
    else if (!rte_sel_found) rte_reason = EVT_DROP_NOROUTE;
    else begin
      rte_drop   = 1'b0;
      rte_reason = EVT_NONE;
    end
  end

  // bank-free decision
  wire rte_same = rte_drop || (rte_check_s2 && !rte_ports_differ);

  // A re-stamp needs an input that is not terminal and a source decision a terminal
  // one, so the two events never meet.
  wire rte_nonmin_evt = rte_sel_valiant && !rte_drop && !rte_reroute_s2;
  reg [EVT_BITS-1:0] rte_evt_code;

  always @(*) begin
    if (rte_restamp_s2) rte_evt_code = EVT_RESTAMP;
    else if (rte_nonmin_evt) rte_evt_code = EVT_NONMIN;
    else rte_evt_code = EVT_NONE;
  end

  // result registers

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rte_res_valid_s3 <= 1'b0;
      rte_res_same_s3  <= 1'b0;
      rte_evt_valid_q  <= 1'b0;
      rte_evt_code_q   <= EVT_NONE;
    end else begin
      rte_res_valid_s3 <= rte_valid_s2;
      rte_res_same_s3  <= rte_valid_s2 && rte_same;
      rte_evt_valid_q  <= rte_valid_s2 && (rte_restamp_s2 || rte_nonmin_evt);
      rte_evt_code_q   <= rte_valid_s2 ? rte_evt_code : EVT_NONE;
    end
  end

  always @(posedge clk) begin
    if (rte_valid_s2) begin
      rte_res_port_s3 <= rte_sel_port;
      rte_res_level_s3 <= rte_phase_s2;
      rte_res_drop_s3 <= rte_drop;
      rte_res_reason_s3 <= rte_reason;
      rte_res_rw_s3 <= rte_next_rw;
      rte_res_version_s3 <= rte_version_s2;
    end
  end

endmodule
