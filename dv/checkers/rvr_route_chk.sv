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
        rte_res_version_s3
      }
  ));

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

endmodule

bind rvr_route rvr_route_chk #(.RADIX(RADIX)) u_rvr_route_chk (.*);
