// Bound checker for rvr_route
module rvr_route_chk #(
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
    rte_pf_read,
    rte_pf_bank,
    rte_pf_group,
    cfg_own_group,
    cfg_own_router,
    cfg_port_role,
    lnk_usable,
    lnk_version,
    cfg_hop_limit,
    cfg_bank_state,
    cfg_class_mode,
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

  localparam integer PORT_BITS = $clog2(RADIX);
  localparam integer CAND_IDX_BITS = $clog2(CANDIDATES);

  input wire clk;
  input wire rst_n;
  input wire [PORT_BITS-1:0] cfg_port_id;
  input wire inp_rte_valid_s1;
  input wire [HDR_INV_BITS+HDR_RW_BITS-1:0] inp_rte_hdr_s1;
  input wire inp_rte_reroute_s1;
  input wire rte_res_valid_s3;
  input wire [PORT_BITS-1:0] rte_res_port_s3;
  input wire [RW_PHASE_BITS-1:0] rte_res_level_s3;
  input wire rte_res_drop_s3;
  input wire [EVT_BITS-1:0] rte_res_reason_s3;
  input wire [HDR_RW_BITS-1:0] rte_res_rw_s3;
  input wire [VERSION_BITS-1:0] rte_res_version_s3;
  input wire rte_res_same_s3;
  input wire rte_pf_read;
  input wire rte_pf_bank;
  input wire [GROUP_IDX_BITS-1:0] rte_pf_group;
  input wire [GROUP_IDX_BITS-1:0] cfg_own_group;
  input wire [LOCAL_IDX_BITS-1:0] cfg_own_router;
  input wire [RADIX*ROLE_BITS-1:0] cfg_port_role;
  input wire [RADIX-1:0] lnk_usable;
  input wire [VERSION_BITS-1:0] lnk_version;
  input wire [RW_HOPS_BITS-1:0] cfg_hop_limit;
  input wire [BANKS*BANK_STATE_BITS-1:0] cfg_bank_state;
  input wire [CLASSES*MODE_BITS-1:0] cfg_class_mode;
  input wire cfg_tbl_wr_valid;
  input wire [TBL_SEL_BITS-1:0] cfg_tbl_wr_sel;
  input wire cfg_tbl_wr_bank;
  input wire [GROUP_IDX_BITS-1:0] cfg_tbl_wr_index;
  input wire [TBL_DATA_BITS-1:0] cfg_tbl_wr_data;
  input wire cfg_tbl_rd_valid;
  input wire [TBL_SEL_BITS-1:0] cfg_tbl_rd_sel;
  input wire cfg_tbl_rd_bank;
  input wire [GROUP_IDX_BITS-1:0] cfg_tbl_rd_index;
  input wire rte_tbl_rd_valid_q;
  input wire [TBL_DATA_BITS-1:0] rte_tbl_rd_data_q;
  input wire rte_init_done_q;
  input wire rte_evt_valid_q;
  input wire [EVT_BITS-1:0] rte_evt_code_q;

  // cycles since reset, saturating at two
  logic [1:0] warm_q;
  wire warm = (warm_q == 2'd2);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) warm_q <= 2'd0;
    else if (!warm) warm_q <= warm_q + 2'd1;
  end

  // request context, two cycles deep
  logic [1:0] valid_h;
  logic [HDR_INV_BITS+HDR_RW_BITS-1:0] hdr_h[2];
  logic [1:0] reroute_h;
  logic [RADIX*ROLE_BITS-1:0] role_h[2];
  logic [RADIX-1:0] usable_h[2];
  logic [GROUP_IDX_BITS-1:0] group_h[2];
  logic [LOCAL_IDX_BITS-1:0] router_h[2];
  logic [RW_HOPS_BITS-1:0] limit_h[2];
  logic [BANKS*BANK_STATE_BITS-1:0] bank_state_h[2];
  logic [VERSION_BITS-1:0] version_h[2];
  logic [CLASSES*MODE_BITS-1:0] mode_h[2];
  logic [1:0] ready_h;
  logic [TBL_SEL_BITS-1:0] table_h[2];
  logic [PORT_ID_BITS-1:0] cand_port_h[2][BANKS][CANDIDATES];
  logic [CANDIDATES-1:0] cand_valid_h[2][BANKS];

  // Shadow of both banks of every table, from the write broadcast. The group RAMs are
  // cleared after reset and the router and terminal flops reset to zero.
  logic [GROUP_ENTRY_BITS-1:0] shadow_group[BANKS][GROUPS];
  logic [ROUTER_ENTRY_BITS-1:0] shadow_router[BANKS][ROUTERS];
  logic [TERM_ENTRY_BITS-1:0] shadow_term[BANKS][TERMINALS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (shadow_group[b, i]) shadow_group[b][i] <= '0;
      foreach (shadow_router[b, i]) shadow_router[b][i] <= '0;
      foreach (shadow_term[b, i]) shadow_term[b][i] <= '0;
    end else if (cfg_tbl_wr_valid) begin
      case (cfg_tbl_wr_sel)
        TBL_GROUP:
        shadow_group[cfg_tbl_wr_bank][cfg_tbl_wr_index] <= cfg_tbl_wr_data[GROUP_ENTRY_BITS-1:0];
        TBL_ROUTER:
        shadow_router[cfg_tbl_wr_bank][cfg_tbl_wr_index[LOCAL_IDX_BITS-1:0]] <=
            cfg_tbl_wr_data[ROUTER_ENTRY_BITS-1:0];
        TBL_TERMINAL:
        shadow_term[cfg_tbl_wr_bank][cfg_tbl_wr_index[LOCAL_IDX_BITS-1:0]] <=
            cfg_tbl_wr_data[TERM_ENTRY_BITS-1:0];
        default: ;
      endcase
    end
  end

  // The header in its first route cycle: its table, bank and bank check, and the
  // candidates of both banks as the shadow holds them then.
  wire [HDR_RW_BITS-1:0] now_rw = inp_rte_hdr_s1[HDR_RW_LSB+:HDR_RW_BITS];
  wire now_valiant_phase = now_rw[RW_NONMIN_BIT] &&
      (now_rw[RW_PHASE_LSB+:RW_PHASE_BITS] == PHASE_SOURCE);
  wire [GROUP_IDX_BITS-1:0] now_target = now_valiant_phase ? now_rw[RW_VGROUP_LSB+:RW_VGROUP_BITS] :
      inp_rte_hdr_s1[HDR_GROUP_LSB+:HDR_GROUP_BITS];
  wire [LOCAL_IDX_BITS-1:0] now_router = inp_rte_hdr_s1[HDR_ROUTER_LSB+:HDR_ROUTER_BITS];
  wire [LOCAL_IDX_BITS-1:0] now_terminal = inp_rte_hdr_s1[HDR_TERM_LSB+:HDR_TERM_BITS];
  wire [ROLE_BITS-1:0] now_own_role = cfg_port_role[cfg_port_id*ROLE_BITS+:ROLE_BITS];
  wire [BANK_STATE_BITS-1:0] now_state[BANKS];
  assign now_state[0] = cfg_bank_state[0+:BANK_STATE_BITS];
  assign now_state[1] = cfg_bank_state[BANK_STATE_BITS+:BANK_STATE_BITS];
  wire now_active = (now_state[1] == BANK_ACTIVE);
  wire now_epoch = now_rw[RW_EPOCH_BIT];
  wire now_bank = (now_own_role == ROLE_TERMINAL || now_state[now_epoch] == BANK_OPEN) ?
      now_active : now_epoch;
  wire now_check = inp_rte_valid_s1 && inp_rte_hdr_s1[HDR_CLASS_LSB+:HDR_CLASS_BITS] == 2'd0 &&
      now_own_role != ROLE_TERMINAL && now_state[!now_bank] != BANK_OPEN;
  wire now_group_lookup = inp_rte_valid_s1 && rte_init_done_q && now_target != cfg_own_group;
  logic [TBL_SEL_BITS-1:0] now_table;
  logic [PORT_ID_BITS-1:0] now_port[BANKS][CANDIDATES];
  logic [CANDIDATES-1:0] now_valid[BANKS];

  always_comb begin
    if (now_target != cfg_own_group) now_table = TBL_GROUP;
    else if (now_router != cfg_own_router) now_table = TBL_ROUTER;
    else now_table = TBL_TERMINAL;
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        case (now_table)
          TBL_GROUP: begin
            now_port[b][k]  = shadow_group[b][now_target][k*GCAND_BITS+GCAND_PORT_LSB+:PORT_ID_BITS];
            now_valid[b][k] = shadow_group[b][now_target][k*GCAND_BITS+GCAND_VALID_BIT];
          end
          TBL_ROUTER: begin
            now_port[b][k]  = shadow_router[b][now_router][k*RCAND_BITS+:PORT_ID_BITS];
            now_valid[b][k] = shadow_router[b][now_router][k*RCAND_BITS+RCAND_VALID_BIT];
          end
          default: begin
            now_port[b][k]  = shadow_term[b][now_terminal][PORT_ID_BITS-1:0];
            now_valid[b][k] = (k == 0) && shadow_term[b][now_terminal][RCAND_VALID_BIT];
          end
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    valid_h <= {valid_h[0], inp_rte_valid_s1};
    reroute_h <= {reroute_h[0], inp_rte_reroute_s1};
    hdr_h[0] <= inp_rte_hdr_s1;
    hdr_h[1] <= hdr_h[0];
    role_h[0] <= cfg_port_role;
    role_h[1] <= role_h[0];
    usable_h[0] <= lnk_usable;
    usable_h[1] <= usable_h[0];
    group_h[0] <= cfg_own_group;
    group_h[1] <= group_h[0];
    router_h[0] <= cfg_own_router;
    router_h[1] <= router_h[0];
    limit_h[0] <= cfg_hop_limit;
    limit_h[1] <= limit_h[0];
    bank_state_h[0] <= cfg_bank_state;
    bank_state_h[1] <= bank_state_h[0];
    version_h[0] <= lnk_version;
    version_h[1] <= version_h[0];
    mode_h[0] <= cfg_class_mode;
    mode_h[1] <= mode_h[0];
    ready_h <= {ready_h[0], rte_init_done_q};
    table_h[0] <= now_table;
    table_h[1] <= table_h[0];
    cand_port_h[0] <= now_port;
    cand_port_h[1] <= cand_port_h[0];
    cand_valid_h[0] <= now_valid;
    cand_valid_h[1] <= cand_valid_h[0];
  end

  // the request this result answers
  wire [HDR_RW_BITS-1:0] req_rw = hdr_h[1][HDR_RW_LSB+:HDR_RW_BITS];
  wire [RW_PHASE_BITS-1:0] req_phase = req_rw[RW_PHASE_LSB+:RW_PHASE_BITS];
  wire req_local = req_rw[RW_LOCAL_BIT];
  wire req_nonmin = req_rw[RW_NONMIN_BIT];
  wire [RW_VGROUP_BITS-1:0] req_vgroup = req_rw[RW_VGROUP_LSB+:RW_VGROUP_BITS];
  wire req_epoch = req_rw[RW_EPOCH_BIT];
  wire [RW_HOPS_BITS-1:0] req_hops = req_rw[RW_HOPS_LSB+:RW_HOPS_BITS];
  wire [HDR_GROUP_BITS-1:0] req_dest_group = hdr_h[1][HDR_GROUP_LSB+:HDR_GROUP_BITS];
  wire [HDR_ROUTER_BITS-1:0] req_dest_router = hdr_h[1][HDR_ROUTER_LSB+:HDR_ROUTER_BITS];
  wire req_dest_own = (req_dest_group == group_h[1]) && (req_dest_router == router_h[1]);
  wire [ROLE_BITS-1:0] req_own_role = role_h[1][cfg_port_id*ROLE_BITS+:ROLE_BITS];
  wire [BANK_STATE_BITS-1:0] req_state0 = bank_state_h[1][0+:BANK_STATE_BITS];
  wire [BANK_STATE_BITS-1:0] req_state1 = bank_state_h[1][BANK_STATE_BITS+:BANK_STATE_BITS];
  wire req_active = (req_state1 == BANK_ACTIVE);
  wire req_epoch_open = ((req_epoch ? req_state1 : req_state0) == BANK_OPEN);
  wire req_bank = (req_own_role == ROLE_TERMINAL || req_epoch_open) ? req_active : req_epoch;
  wire req_restamp = valid_h[1] && !reroute_h[1] && req_own_role != ROLE_TERMINAL && req_epoch_open;
  wire req_in_valiant = req_nonmin && (req_phase == PHASE_ONE_GLOBAL) && (req_vgroup == group_h[1]);
  wire req_hop_fail = !reroute_h[1] && (req_hops > limit_h[1]);
  wire req_misroute = !reroute_h[1] && (req_own_role == ROLE_GLOBAL) &&
      (req_dest_group != group_h[1]) && !req_in_valiant;

  // a source decision may set nonmin and the Valiant group, nothing else may
  wire [HDR_CLASS_BITS-1:0] req_class = hdr_h[1][HDR_CLASS_LSB+:HDR_CLASS_BITS];
  wire [MODE_BITS-1:0] req_mode = mode_h[1][req_class*MODE_BITS+:MODE_BITS];
  wire req_decide = (req_class != 2'd0) && (req_mode == MODE_UGAL || req_mode == MODE_VALIANT) &&
      (req_own_role == ROLE_TERMINAL) && (req_phase == PHASE_SOURCE) && !req_nonmin &&
      (req_dest_group != group_h[1]);
  wire res_nonmin_set = rte_res_rw_s3[RW_NONMIN_BIT] && !req_nonmin;
  wire [RW_VGROUP_BITS-1:0] res_vgroup = rte_res_rw_s3[RW_VGROUP_LSB+:RW_VGROUP_BITS];

  // the chosen hop
  wire [ROLE_BITS-1:0] res_role = role_h[1][rte_res_port_s3*ROLE_BITS+:ROLE_BITS];
  wire res_usable = usable_h[1][rte_res_port_s3];
  wire res_forward = rte_res_valid_s3 && !rte_res_drop_s3;
  logic res_hop_legal;
  logic [HDR_RW_BITS-1:0] res_rw;

  always_comb begin
    case (res_role)
      ROLE_LOCAL: res_hop_legal = !req_local;
      ROLE_GLOBAL: res_hop_legal = req_phase < (req_nonmin ? PHASE_TWO_GLOBAL : PHASE_ONE_GLOBAL);
      ROLE_TERMINAL: res_hop_legal = req_dest_own;
      default: res_hop_legal = 1'b0;
    endcase
  end

  always_comb begin
    res_rw = '0;
    res_rw[RW_PHASE_LSB+:RW_PHASE_BITS] = req_phase;
    res_rw[RW_LOCAL_BIT] = req_local;
    res_rw[RW_NONMIN_BIT] = req_nonmin || res_nonmin_set;
    res_rw[RW_VGROUP_LSB+:RW_VGROUP_BITS] = res_nonmin_set ? res_vgroup : req_vgroup;
    res_rw[RW_EPOCH_BIT] = req_bank;
    res_rw[RW_HOPS_LSB+:RW_HOPS_BITS] = req_hops;
    if (res_role == ROLE_LOCAL) begin
      res_rw[RW_LOCAL_BIT] = 1'b1;
      res_rw[RW_HOPS_LSB+:RW_HOPS_BITS] = (&req_hops) ? req_hops : req_hops + 1'b1;
    end else if (res_role == ROLE_GLOBAL) begin
      res_rw[RW_PHASE_LSB+:RW_PHASE_BITS] = req_phase + 1'b1;
      res_rw[RW_LOCAL_BIT] = 1'b0;
      res_rw[RW_HOPS_LSB+:RW_HOPS_BITS] = (&req_hops) ? req_hops : req_hops + 1'b1;
    end
  end

  // Deterministic choice in each bank: the first legal candidate going round from the
  // hash slot, where legal means valid, below RADIX and a usable port that escalation
  // allows.
  wire [CAND_IDX_BITS-1:0] req_hash;
  logic [CANDIDATES-1:0] req_legal[BANKS];
  logic req_found[BANKS];
  logic [CAND_IDX_BITS-1:0] req_index[BANKS];
  logic [PORT_ID_BITS-1:0] req_port[BANKS];

  function automatic logic [CAND_IDX_BITS-1:0] fold(input logic [HDR_DEST_BITS-1:0] dest);
    logic [CAND_IDX_BITS-1:0] h = '0;
    for (int i = 0; i < HDR_DEST_BITS; i += CAND_IDX_BITS) h ^= dest[i+:CAND_IDX_BITS];
    return h;
  endfunction

  assign req_hash = fold(hdr_h[1][HDR_DEST_LSB+:HDR_DEST_BITS]);

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < CANDIDATES; k++) begin
        logic [PORT_ID_BITS-1:0] port;
        logic [ROLE_BITS-1:0] role;
        logic allowed;
        port = cand_port_h[1][b][k];
        role = role_h[1][port[PORT_BITS-1:0]*ROLE_BITS+:ROLE_BITS];
        case (role)
          ROLE_LOCAL: allowed = !req_local;
          ROLE_GLOBAL: allowed = req_phase < (req_nonmin ? PHASE_TWO_GLOBAL : PHASE_ONE_GLOBAL);
          ROLE_TERMINAL: allowed = req_dest_own;
          default: allowed = 1'b0;
        endcase
        req_legal[b][k] = ready_h[1] && cand_valid_h[1][b][k] && 32'(port) < RADIX &&
            usable_h[1][port[PORT_BITS-1:0]] && allowed;
      end
      req_found[b] = |req_legal[b];
      req_index[b] = req_hash;
      for (int i = CANDIDATES - 1; i >= 0; i--) begin
        if (req_legal[b][CAND_IDX_BITS'(req_hash+i)]) req_index[b] = CAND_IDX_BITS'(req_hash + i);
      end
      req_port[b] = cand_port_h[1][b][req_index[b]];
    end
  end

  // the bank check and the same bit it must give, set for every drop whatever its reason
  wire req_other = !req_bank;
  wire req_other_open =
      bank_state_h[1][req_other*BANK_STATE_BITS+:BANK_STATE_BITS] == BANK_OPEN;
  wire req_ordered = (req_class == 2'd0);
  wire req_check = req_ordered && req_own_role != ROLE_TERMINAL && !req_other_open;
  wire req_differ = req_found[0] && req_found[1] && req_port[0] != req_port[1];
  wire req_same = rte_res_drop_s3 || (req_check && !req_differ);

  // one result exactly two cycles after each request, and none without one
  a_result_timing :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> rte_res_valid_s3 == valid_h[1]);

  a_result_known :
  assert property (@(posedge clk) disable iff (!rst_n) rte_res_valid_s3 |-> !$isunknown(
      {
        rte_res_port_s3,
        rte_res_level_s3,
        rte_res_drop_s3,
        rte_res_reason_s3,
        rte_res_rw_s3,
        rte_res_version_s3,
        rte_res_same_s3
      }
  ));

  // the bank check bit, and the class 0 choice it is compared with
  a_same_bit :
  assert property (@(posedge clk) disable iff (!rst_n) rte_res_valid_s3 |->
      rte_res_same_s3 == req_same);

  a_c0_port :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward && req_ordered |->
      req_found[req_bank] && rte_res_port_s3 == req_port[req_bank][PORT_BITS-1:0]);

  a_c0_found :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && req_ordered && !req_hop_fail && !req_misroute |->
      rte_res_drop_s3 == !req_found[req_bank]);

  // at most one access per group RAM in a cycle once the clear is done
  logic [BANKS*2-1:0] ram_crowded;
  wire unused_pf_index = ^rte_pf_group[GROUP_IDX_BITS-1:1];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int h = 0; h < 2; h++) begin
        int accesses;
        accesses = 0;
        if (cfg_tbl_wr_valid && cfg_tbl_wr_sel == TBL_GROUP && cfg_tbl_wr_bank == b[0] &&
            cfg_tbl_wr_index[0] == h[0])
          accesses++;
        if (cfg_tbl_rd_valid && cfg_tbl_rd_sel == TBL_GROUP && cfg_tbl_rd_bank == b[0] &&
            cfg_tbl_rd_index[0] == h[0])
          accesses++;
        if (now_group_lookup && now_bank == b[0] && now_target[0] == h[0]) accesses++;
        if (now_group_lookup && now_check && now_bank != b[0] && now_target[0] == h[0])
          accesses++;
        if (rte_pf_read && rte_pf_bank == b[0] && rte_pf_group[0] == h[0]) accesses++;
        ram_crowded[b*2+h] = accesses > 1;
      end
    end
  end

  a_ram_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) rte_init_done_q |-> ram_crowded == '0);

  // a chosen port is legal
  a_port_below_radix :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward |->
      32'(rte_res_port_s3) < RADIX);

  a_port_usable :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward |-> res_usable);

  a_port_escalation :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward |-> res_hop_legal);

  a_level_is_phase :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward |->
      rte_res_level_s3 == req_phase);

  a_rw_rewrite :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward |-> rte_res_rw_s3 == res_rw);

  a_version :
  assert property (@(posedge clk) disable iff (!rst_n) rte_res_valid_s3 |->
      rte_res_version_s3 == version_h[1]);

  // containment order
  a_drop_hoplimit :
  assert property (@(posedge clk) disable iff (!rst_n) rte_res_valid_s3 && req_hop_fail |->
      rte_res_drop_s3 && rte_res_reason_s3 == EVT_DROP_HOPLIMIT);

  a_drop_misroute :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && !req_hop_fail && req_misroute |->
      rte_res_drop_s3 && rte_res_reason_s3 == EVT_DROP_MISROUTE);

  a_drop_reason :
  assert property (@(posedge clk) disable iff (!rst_n) rte_res_valid_s3 |->
      (rte_res_drop_s3 ? (rte_res_reason_s3 inside {EVT_DROP_NOROUTE, EVT_DROP_DISABLED,
                                                     EVT_DROP_MISROUTE, EVT_DROP_HOPLIMIT}) :
                         (rte_res_reason_s3 == EVT_NONE)));

  a_drop_noroute_only_after_checks :
  assert property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && rte_res_drop_s3 &&
      rte_res_reason_s3 inside {EVT_DROP_NOROUTE, EVT_DROP_DISABLED} |->
      !req_hop_fail && !req_misroute);

  a_nonmin_at_decision :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward && res_nonmin_set |->
      req_decide);

  a_valiant_group :
  assert property (@(posedge clk) disable iff (!rst_n) res_forward && res_nonmin_set |->
      res_vgroup != group_h[1] && res_vgroup != req_dest_group);

  // re-stamp and non-minimal events
  a_restamp_event :
  assert property (@(posedge clk) disable iff (!rst_n) warm |->
      (rte_evt_valid_q && rte_evt_code_q == EVT_RESTAMP) == req_restamp);

  a_nonmin_event :
  assert property (@(posedge clk) disable iff (!rst_n) warm |->
      (rte_evt_valid_q && rte_evt_code_q == EVT_NONMIN) ==
      (res_forward && res_nonmin_set && !reroute_h[1]));

  a_event_code :
  assert property (@(posedge clk) disable iff (!rst_n) rte_evt_valid_q |->
      rte_evt_code_q inside {EVT_RESTAMP, EVT_NONMIN});

  // bank states seen by a lookup
  a_one_active_bank :
  assert property (@(posedge clk) disable iff (!rst_n) inp_rte_valid_s1 |->
      (cfg_bank_state[0+:BANK_STATE_BITS] == BANK_ACTIVE) !=
      (cfg_bank_state[BANK_STATE_BITS+:BANK_STATE_BITS] == BANK_ACTIVE));

  // table commands from the control plane
  a_tbl_after_init :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_wr_valid || cfg_tbl_rd_valid |->
      rte_init_done_q);

  a_tbl_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_tbl_wr_valid && cfg_tbl_rd_valid));

  a_tbl_write_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_wr_valid |->
      cfg_bank_state[cfg_tbl_wr_bank*BANK_STATE_BITS+:BANK_STATE_BITS] == BANK_OPEN);

  a_tbl_read_open_bank :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_rd_valid |->
      cfg_bank_state[cfg_tbl_rd_bank*BANK_STATE_BITS+:BANK_STATE_BITS] == BANK_OPEN);

  a_tbl_write_index :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_wr_valid |->
      cfg_tbl_wr_sel == TBL_GROUP ||
      ((cfg_tbl_wr_sel inside {TBL_ROUTER, TBL_TERMINAL}) && 32'(cfg_tbl_wr_index) < ROUTERS));

  a_tbl_read_index :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_rd_valid |->
      cfg_tbl_rd_sel == TBL_GROUP ||
      ((cfg_tbl_rd_sel inside {TBL_ROUTER, TBL_TERMINAL}) && 32'(cfg_tbl_rd_index) < ROUTERS));

  a_tbl_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_tbl_wr_valid |-> !$isunknown(
      {cfg_tbl_wr_sel, cfg_tbl_wr_bank, cfg_tbl_wr_index, cfg_tbl_wr_data}
  ));

  a_tbl_read_answer :
  assert property (@(posedge clk) disable iff (!rst_n) warm |-> rte_tbl_rd_valid_q == $past(
      cfg_tbl_rd_valid, 2
  ));

  a_tbl_read_known :
  assert property (@(posedge clk) disable iff (!rst_n) rte_tbl_rd_valid_q |-> !$isunknown(
      rte_tbl_rd_data_q
  ));

  a_init_done_holds :
  assert property (@(posedge clk) disable iff (!rst_n) rte_init_done_q |=> rte_init_done_q);

  // cover points
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) rte_res_valid_s3 ##1 rte_res_valid_s3);
  c_restamp :
  cover property (@(posedge clk) disable iff (!rst_n) rte_evt_valid_q);
  c_drop_noroute :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && rte_res_drop_s3 && rte_res_reason_s3 == EVT_DROP_NOROUTE);
  c_drop_disabled :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && rte_res_drop_s3 && rte_res_reason_s3 == EVT_DROP_DISABLED);
  c_drop_misroute :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && rte_res_drop_s3 && rte_res_reason_s3 == EVT_DROP_MISROUTE);
  c_drop_hoplimit :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && rte_res_drop_s3 && rte_res_reason_s3 == EVT_DROP_HOPLIMIT);
  c_global_hop :
  cover property (@(posedge clk) disable iff (!rst_n) res_forward && res_role == ROLE_GLOBAL);
  c_local_hop :
  cover property (@(posedge clk) disable iff (!rst_n) res_forward && res_role == ROLE_LOCAL);
  c_nonmin :
  cover property (@(posedge clk) disable iff (!rst_n) res_forward && res_nonmin_set);
  c_terminal_hop :
  cover property (@(posedge clk) disable iff (!rst_n) res_forward && res_role == ROLE_TERMINAL);

  // bank check outcomes
  wire res_checked = rte_res_valid_s3 && req_check;
  wire both_found = req_found[0] && req_found[1];
  logic [CANDIDATES-1:0] cand_differ;

  always_comb begin
    for (int k = 0; k < CANDIDATES; k++) begin
      cand_differ[k] = cand_valid_h[1][0][k] != cand_valid_h[1][1][k] ||
          (cand_valid_h[1][0][k] && cand_port_h[1][0][k] != cand_port_h[1][1][k]);
    end
  end

  c_same_unchosen :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_checked && rte_res_same_s3 && both_found && req_index[0] == req_index[1] &&
      !cand_differ[req_index[0]] && cand_differ != '0);
  c_same_group :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_checked && rte_res_same_s3 && both_found && table_h[1] == TBL_GROUP);
  c_same_router :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_checked && rte_res_same_s3 && both_found && table_h[1] == TBL_ROUTER);
  c_same_terminal :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_checked && rte_res_same_s3 && both_found && table_h[1] == TBL_TERMINAL);
  c_same_none_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_checked && rte_res_same_s3 && !req_found[0] && !req_found[1]);
  c_differ_port :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_checked && !rte_res_same_s3 && both_found && req_port[0] != req_port[1]);
  c_same_one_found :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_checked && rte_res_same_s3 && !rte_res_drop_s3 && !req_found[!req_bank]);
  c_same_drop :
  cover property (@(posedge clk) disable iff (!rst_n)
      rte_res_valid_s3 && req_ordered && !req_check && rte_res_drop_s3 && rte_res_same_s3);
  c_other_open :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_forward && req_ordered && req_own_role != ROLE_TERMINAL && req_other_open &&
      !rte_res_same_s3);
  c_terminal_input :
  cover property (@(posedge clk) disable iff (!rst_n)
      res_forward && req_ordered && req_own_role == ROLE_TERMINAL && !req_differ &&
      !rte_res_same_s3);

endmodule

bind rvr_route rvr_route_chk #(.RADIX(RADIX)) u_rvr_route_chk (.*);
