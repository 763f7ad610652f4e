// Input port. Flits are checked and written into a four-bank buffer while the header
// goes through the route lookup; a routed packet joins its list and the read
// scheduler sends one flit per cycle onto this input's row bus lane, rewriting the
// header's routing word on the way. Credits for freed space return on the credit
// channel, and the per-VC packet counts drive the VC-empty vector.
module rvr_inport #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    cfg_port_id,
    rvr_link_up,
    rvr_in_flit_valid,
    rvr_in_flit_data,
    rvr_in_flit_vc,
    rvr_in_flit_head,
    rvr_in_flit_tail,
    rvr_in_flit_pool,
    rvr_in_flit_stomp,
    inp_crd_valid_q,
    inp_crd_vc_q,
    inp_crd_pool_q,
    inp_crd_count_q,
    inp_vc_empty_q,
    inp_ses_block_q,
    inp_row_valid_s6,
    inp_row_data_s6,
    inp_row_col_s6,
    inp_row_orow_s6,
    inp_row_vc_s6,
    inp_row_level_s6,
    inp_row_class_s6,
    inp_row_head_s6,
    inp_row_tail_s6,
    inp_row_stomp_s6,
    inp_row_pool_s6,
    til_rcrd_valid,
    til_rcrd_vc,
    til_rcrd_pool,
    dep_all,
    dep_c0,
    cfg_own_group,
    cfg_own_router,
    cfg_port_role,
    lnk_usable,
    lnk_live,
    lnk_off,
    lnk_version,
    cfg_hop_limit,
    cfg_rsv_vc,
    cfg_bank_state,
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
    inp_ing_evt_valid_q,
    inp_ing_evt_code_q,
    inp_rd_evt_valid_q,
    inp_rd_evt_code_q,
    rte_evt_valid_q,
    rte_evt_code_q,
    cfg_class_mode,
    cfg_class_bias,
    cfg_hint_age,
    rte_occ_bc_q,
    rte_hint_bc_q,
    inp_hint,
    inp_rn_add_valid_q,
    inp_rn_add_port_q,
    inp_rn_add_epoch_q,
    inp_rn_sub_valid_q,
    inp_rn_sub_port_q,
    inp_rn_sub_epoch_q,
    inp_rn_dis_valid_q,
    inp_rn_dis_port_q,
    inp_rn_dis_epoch_q
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_inport_desc.vh"

  localparam integer NLISTS = VCS * (TILE_DIM + 1);
  localparam integer C0_BASE = VCS * TILE_DIM;
  localparam integer LIST_BITS = $clog2(NLISTS);
  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer HDR_BITS = HDR_INV_BITS + HDR_RW_BITS;
  localparam [EVT_INC_BITS-1:0] EVT_ONE = 1;

  input wire clk;
  input wire rst_n;
  input wire [PORT_BITS-1:0] cfg_port_id;
  input wire rvr_link_up;

  // receive flit channel
  input wire rvr_in_flit_valid;
  input wire [FLIT_BITS-1:0] rvr_in_flit_data;
  input wire [VC_BITS-1:0] rvr_in_flit_vc;
  input wire rvr_in_flit_head;
  input wire rvr_in_flit_tail;
  input wire rvr_in_flit_pool;
  input wire rvr_in_flit_stomp;

  // credit channel
  output wire inp_crd_valid_q;
  output wire [VC_BITS-1:0] inp_crd_vc_q;
  output wire inp_crd_pool_q;
  output wire [CRD_COUNT_BITS-1:0] inp_crd_count_q;
  output wire [VCS-1:0] inp_vc_empty_q;

  // link_en hold while four class 0 sessions are pending with the link down
  output wire inp_ses_block_q;

  // row bus lane
  output reg inp_row_valid_s6;
  output reg [FLIT_BITS-1:0] inp_row_data_s6;
  output reg [TILE_BITS-1:0] inp_row_col_s6;
  output reg [TILE_BITS-1:0] inp_row_orow_s6;
  output reg [VC_BITS-1:0] inp_row_vc_s6;
  output reg [RW_PHASE_BITS-1:0] inp_row_level_s6;
  output reg [HDR_CLASS_BITS-1:0] inp_row_class_s6;
  output reg inp_row_head_s6;
  output reg inp_row_tail_s6;
  output reg inp_row_stomp_s6;
  output reg inp_row_pool_s6;

  // row pool credits and departures
  input wire [TILE_DIM-1:0] til_rcrd_valid;
  input wire [TILE_DIM*VC_BITS-1:0] til_rcrd_vc;
  input wire [TILE_DIM-1:0] til_rcrd_pool;
  input wire [VCS*DEP_BITS-1:0] dep_all;
  input wire [VCS*DEP_BITS-1:0] dep_c0;

  // configuration
  input wire [GROUP_IDX_BITS-1:0] cfg_own_group;
  input wire [LOCAL_IDX_BITS-1:0] cfg_own_router;
  input wire [RADIX*ROLE_BITS-1:0] cfg_port_role;
  input wire [RADIX-1:0] lnk_usable;
  input wire [RADIX-1:0] lnk_live;
  input wire [RADIX-1:0] lnk_off;
  input wire [VERSION_BITS-1:0] lnk_version;
  input wire [RW_HOPS_BITS-1:0] cfg_hop_limit;
  input wire [VCS-1:0] cfg_rsv_vc;
  input wire [BANKS*BANK_STATE_BITS-1:0] cfg_bank_state;

  // route tables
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
  output wire inp_ing_evt_valid_q;
  output wire [EVT_BITS-1:0] inp_ing_evt_code_q;
  output wire inp_rd_evt_valid_q;
  output wire [EVT_BITS-1:0] inp_rd_evt_code_q;
  output wire rte_evt_valid_q;
  output wire [EVT_BITS-1:0] rte_evt_code_q;

  // adaptive selection
  input wire [CLASSES*MODE_BITS-1:0] cfg_class_mode;
  input wire [CLASSES*BIAS_BITS-1:0] cfg_class_bias;
  input wire [HINT_AGE_BITS-1:0] cfg_hint_age;
  input wire [RADIX*OCC_VEC_BITS-1:0] rte_occ_bc_q;
  input wire [RADIX*HINT_VEC_BITS-1:0] rte_hint_bc_q;
  output wire [HINT_VEC_BITS-1:0] inp_hint;

  // route notices: a forward result, a re-route's old route, a discard of a routed packet
  output reg inp_rn_add_valid_q;
  output reg [PORT_BITS-1:0] inp_rn_add_port_q;
  output reg inp_rn_add_epoch_q;
  output reg inp_rn_sub_valid_q;
  output reg [PORT_BITS-1:0] inp_rn_sub_port_q;
  output reg inp_rn_sub_epoch_q;
  output reg inp_rn_dis_valid_q;
  output reg [PORT_BITS-1:0] inp_rn_dis_port_q;
  output reg inp_rn_dis_epoch_q;

  // ingress

  wire ing_link_up;
  wire ing_link_s1;
  wire ing_link_rise;
  wire ing_valid_s1;
  wire [VCS*LEN_BITS-1:0] crd_rsv_free;
  wire [BUF_CNT_BITS-1:0] crd_sh_free;
  wire [BUF_ADDR_BITS-1:0] buf_wr_slot;
  wire ing_wr_valid;
  wire [FLIT_BITS-1:0] ing_wr_data;
  wire ing_wr_tail;
  wire ing_wr_stomp;
  wire ing_wr_crcbad;
  wire ing_wr_cut;
  wire ing_wr_link;
  wire ing_wr_link_sb;
  wire [BUF_ADDR_BITS-1:0] ing_wr_prev;
  wire [VC_BITS-1:0] ing_wr_vc;
  wire [VCS-1:0] ing_cut_valid;
  wire [VCS-1:0] ing_cut_sb;
  wire [VCS*BUF_ADDR_BITS-1:0] ing_cut_slot;
  wire ing_bad_valid;
  wire [BUF_ADDR_BITS-1:0] ing_bad_slot;
  wire ing_bad_value;
  wire ing_hdr_accept;
  wire ing_hdr_pool;
  wire ing_alloc_valid;
  wire ing_alloc_pool;
  wire [VC_BITS-1:0] ing_alloc_vc;
  wire [LEN_BITS-1:0] ing_alloc_len;
  wire ing_stray_valid;
  wire ing_stray_pool;
  wire [VC_BITS-1:0] ing_stray_vc;
  wire [EVT_CODES*EVT_INC_BITS-1:0] ing_evt_inc;
  wire lst_free_valid;
  wire [BUF_ADDR_BITS-1:0] lst_free_slot;

  rvr_inport_ingress #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_ingress (
      .clk              (clk),
      .rst_n            (rst_n),
      .rvr_link_up      (rvr_link_up),
      .rvr_in_flit_valid(rvr_in_flit_valid),
      .rvr_in_flit_data (rvr_in_flit_data),
      .rvr_in_flit_vc   (rvr_in_flit_vc),
      .rvr_in_flit_head (rvr_in_flit_head),
      .rvr_in_flit_tail (rvr_in_flit_tail),
      .rvr_in_flit_pool (rvr_in_flit_pool),
      .rvr_in_flit_stomp(rvr_in_flit_stomp),
      .ing_link_up      (ing_link_up),
      .ing_link_s1      (ing_link_s1),
      .ing_link_rise    (ing_link_rise),
      .ing_valid_s1     (ing_valid_s1),
      .crd_rsv_free     (crd_rsv_free),
      .crd_sh_free      (crd_sh_free),
      .buf_wr_slot      (buf_wr_slot),
      .ing_wr_valid     (ing_wr_valid),
      .ing_wr_data      (ing_wr_data),
      .ing_wr_tail      (ing_wr_tail),
      .ing_wr_stomp     (ing_wr_stomp),
      .ing_wr_crcbad    (ing_wr_crcbad),
      .ing_wr_cut       (ing_wr_cut),
      .ing_wr_link      (ing_wr_link),
      .ing_wr_link_sb   (ing_wr_link_sb),
      .ing_wr_prev      (ing_wr_prev),
      .ing_wr_vc        (ing_wr_vc),
      .ing_cut_valid    (ing_cut_valid),
      .ing_cut_sb       (ing_cut_sb),
      .ing_cut_slot     (ing_cut_slot),
      .lst_free_valid   (lst_free_valid),
      .lst_free_slot    (lst_free_slot),
      .ing_bad_valid    (ing_bad_valid),
      .ing_bad_slot     (ing_bad_slot),
      .ing_bad_value    (ing_bad_value),
      .ing_hdr_accept   (ing_hdr_accept),
      .ing_hdr_pool     (ing_hdr_pool),
      .ing_alloc_valid  (ing_alloc_valid),
      .ing_alloc_pool   (ing_alloc_pool),
      .ing_alloc_vc     (ing_alloc_vc),
      .ing_alloc_len    (ing_alloc_len),
      .ing_stray_valid  (ing_stray_valid),
      .ing_stray_pool   (ing_stray_pool),
      .ing_stray_vc     (ing_stray_vc),
      .ing_evt_inc      (ing_evt_inc)
  );

  // buffer

  wire buf_force_valid;
  wire [1:0] buf_force_bank;
  wire [BUF_BANKS-1:0] buf_keep_off;
  wire lst_rd_valid;
  wire [BUF_ADDR_BITS-1:0] lst_rd_slot;
  wire lst_rd_hold;
  wire lst_rd_early;
  wire [FLIT_BITS-1:0] buf_rd_data;
  wire buf_copy_hit;
  wire [FLIT_BITS-1:0] buf_copy_data;
  reg rdo_valid_q;
  wire [BUF_ADDR_BITS-1:0] lst_lk_slot;
  wire [BUF_ADDR_BITS-1:0] buf_lk_next;
  wire buf_lk_nextv;
  wire buf_lk_tail;
  wire buf_lk_stomp;
  wire buf_lk_crcbad;
  wire buf_lk_cut;
  wire [BUF_ADDR_BITS-1:0] lst_lk_head_slot;
  wire [BUF_ADDR_BITS-1:0] buf_lk_head_next;
  wire buf_lk_head_nextv;
  wire buf_lk_head_tail;
  wire buf_lk_head_stomp;
  wire buf_lk_head_crcbad;
  wire buf_lk_head_cut;

  rvr_inport_buf #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_buf (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_valid_s1      (ing_valid_s1),
      .ing_wr_valid      (ing_wr_valid),
      .ing_wr_data       (ing_wr_data),
      .ing_wr_tail       (ing_wr_tail),
      .ing_wr_stomp      (ing_wr_stomp),
      .ing_wr_crcbad     (ing_wr_crcbad),
      .ing_wr_cut        (ing_wr_cut),
      .ing_wr_link       (ing_wr_link),
      .ing_wr_link_sb    (ing_wr_link_sb),
      .ing_wr_prev       (ing_wr_prev),
      .buf_wr_slot       (buf_wr_slot),
      .buf_force_valid   (buf_force_valid),
      .buf_force_bank    (buf_force_bank),
      .buf_keep_off      (buf_keep_off),
      .lst_rd_valid      (lst_rd_valid),
      .lst_rd_slot       (lst_rd_slot),
      .lst_rd_hold       (lst_rd_hold),
      .buf_rd_data       (buf_rd_data),
      .buf_copy_hit      (buf_copy_hit),
      .buf_copy_data     (buf_copy_data),
      .lst_free_valid    (lst_free_valid),
      .lst_free_slot     (lst_free_slot),
      .ing_cut_sb        (ing_cut_sb),
      .ing_cut_slot      (ing_cut_slot),
      .lst_lk_slot       (lst_lk_slot),
      .buf_lk_next       (buf_lk_next),
      .buf_lk_nextv      (buf_lk_nextv),
      .buf_lk_tail       (buf_lk_tail),
      .buf_lk_stomp      (buf_lk_stomp),
      .buf_lk_crcbad     (buf_lk_crcbad),
      .buf_lk_cut        (buf_lk_cut),
      .lst_lk_head_slot  (lst_lk_head_slot),
      .buf_lk_head_next  (buf_lk_head_next),
      .buf_lk_head_nextv (buf_lk_head_nextv),
      .buf_lk_head_tail  (buf_lk_head_tail),
      .buf_lk_head_stomp (buf_lk_head_stomp),
      .buf_lk_head_crcbad(buf_lk_head_crcbad),
      .buf_lk_head_cut   (buf_lk_head_cut)
  );

  // ingress events seen by the lists one cycle later
  reg ev_link_valid_q;
  reg [VC_BITS-1:0] ev_link_vc_q;
  reg [BUF_ADDR_BITS-1:0] ev_link_prev_q;
  reg [BUF_ADDR_BITS-1:0] ev_link_new_q;
  reg ev_link_tail_q;
  reg ev_link_stomp_q;
  reg ev_link_crcbad_q;
  reg ev_link_cut_q;
  reg [VCS-1:0] ev_cut_valid_q;
  reg [VCS*BUF_ADDR_BITS-1:0] ev_cut_slot_q;
  reg ev_bad_valid_q;
  reg [BUF_ADDR_BITS-1:0] ev_bad_slot_q;
  reg ev_bad_value_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_link_valid_q <= 1'b0;
      ev_cut_valid_q  <= {VCS{1'b0}};
      ev_bad_valid_q  <= 1'b0;
    end else begin
      ev_link_valid_q <= ing_wr_valid && ing_wr_link;
      ev_cut_valid_q  <= ing_cut_valid;
      ev_bad_valid_q  <= ing_bad_valid;
    end
  end

  always @(posedge clk) begin
    ev_link_vc_q <= ing_wr_vc;
    ev_link_prev_q <= ing_wr_prev;
    ev_link_new_q <= buf_wr_slot;
    ev_link_tail_q <= ing_wr_tail;
    ev_link_stomp_q <= ing_wr_stomp;
    ev_link_crcbad_q <= ing_wr_crcbad;
    ev_link_cut_q <= ing_wr_cut;
    ev_cut_slot_q <= ing_cut_slot;
    ev_bad_slot_q <= ing_bad_slot;
    ev_bad_value_q <= ing_bad_value;
  end

  // route request: a new header always, a re-route in a cycle without one

  wire ing_pin_hdr = rvr_in_flit_valid && ing_link_up && rvr_in_flit_head;
  wire rr_issue;
  wire [DESC_BITS-1:0] rr_desc;
  wire [LIST_BITS-1:0] rr_list;
  wire [BUF_ADDR_BITS-1:0] rr_slot;
  reg inp_rte_valid_s1;
  reg inp_rte_reroute_s1;
  reg [HDR_BITS-1:0] inp_rte_hdr_s1;

  // a re-routed packet's place, carried alongside its request
  reg [LIST_BITS-1:0] rr_list_s1;
  reg [BUF_ADDR_BITS-1:0] rr_slot_s1;
  reg rr_pool_s1;
  reg rr_fence_s1;
  reg [FENCE_CNT_BITS-1:0] rr_target_s1;
  reg rr_session_s1;
  reg [SESSION_BITS-1:0] rr_session_id_s1;
  reg [PORT_BITS-1:0] rr_port_s1;
  reg rr_epoch_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inp_rte_valid_s1   <= 1'b0;
      inp_rte_reroute_s1 <= 1'b0;
    end else begin
      inp_rte_valid_s1   <= ing_pin_hdr || rr_issue;
      inp_rte_reroute_s1 <= !ing_pin_hdr && rr_issue;
    end
  end

  always @(posedge clk) begin
    if (ing_pin_hdr) inp_rte_hdr_s1 <= rvr_in_flit_data[HDR_BITS-1:0];
    else if (rr_issue) inp_rte_hdr_s1 <= rr_desc[DESC_HDR_LSB+:HDR_BITS];
    rr_list_s1 <= rr_list;
    rr_slot_s1 <= rr_slot;
    rr_pool_s1 <= rr_desc[DESC_POOL_BIT];
    rr_fence_s1 <= rr_desc[DESC_FENCE_BIT];
    rr_target_s1 <= rr_desc[DESC_TARGET_LSB+:FENCE_CNT_BITS];
    rr_session_s1 <= rr_desc[DESC_SESSION_BIT];
    rr_session_id_s1 <= rr_desc[DESC_SESSION_LSB+:SESSION_BITS];
    rr_port_s1 <= rr_desc[DESC_PORT_LSB+:PORT_BITS];
    rr_epoch_s1 <= rr_desc[DESC_RW_LSB+RW_EPOCH_BIT];
  end

  // Remap fence of an arriving class 0 header. The target is the number of class 0
  // headers that had arrived on the fence VC before this one. A fence naming the
  // packet's own VC or no VC is ignored.
  wire [VCS*FENCE_CNT_BITS-1:0] ord_arrived_q;
  wire [HDR_RW_BITS-1:0] ing_rw_s1 = inp_rte_hdr_s1[HDR_RW_LSB+:HDR_RW_BITS];
  wire [VC_BITS-1:0] ing_fence_vc = ing_rw_s1[RW_FENCE_VC_LSB+:RW_FENCE_VC_BITS];
  wire ing_class0 = (inp_rte_hdr_s1[HDR_CLASS_LSB+:HDR_CLASS_BITS] == 2'd0);
  wire ing_c0_accept = ing_hdr_accept && ing_class0;
  wire ing_fence = ing_class0 && ing_rw_s1[RW_FENCE_BIT] && (ing_fence_vc != ing_wr_vc) &&
      (ing_fence_vc < VCS[VC_BITS-1:0]);
  wire [FENCE_CNT_BITS-1:0] ing_target = ord_arrived_q[ing_fence_vc*FENCE_CNT_BITS+:FENCE_CNT_BITS];

  // class 0 session fence of this link
  wire lst_drop_valid_q;
  wire [VC_BITS-1:0] lst_drop_vc_q;
  wire lst_drop_c0_q;
  wire ses_mark;
  wire [SESSION_BITS-1:0] ses_id;
  wire [SESSION_BITS-1:0] ses_opened_q;
  wire [2:0] ses_pending_q;
  wire ing_session = ing_class0 && ses_mark;

  rvr_inport_session #(
      .RADIX(RADIX)
  ) u_session (
      .clk                (clk),
      .rst_n              (rst_n),
      .ing_link_s1        (ing_link_s1),
      .ing_link_rise      (ing_link_rise),
      .ing_c0_valid       (ing_c0_accept),
      .dep_c0             (dep_c0),
      .lst_c0_drop_valid_q(lst_drop_valid_q && lst_drop_c0_q),
      .ses_mark           (ses_mark),
      .ses_id             (ses_id),
      .ses_opened_q       (ses_opened_q),
      .ses_pending_q      (ses_pending_q),
      .ses_block_q        (inp_ses_block_q)
  );

  wire rte_res_valid_s3;
  wire [PORT_BITS-1:0] rte_res_port_s3;
  wire [RW_PHASE_BITS-1:0] rte_res_level_s3;
  wire rte_res_drop_s3;
  wire [EVT_BITS-1:0] rte_res_reason_s3;
  wire [HDR_RW_BITS-1:0] rte_res_rw_s3;
  wire [VERSION_BITS-1:0] rte_res_version_s3;
  wire rte_res_same_s3;

  rvr_route #(
      .RADIX(RADIX)
  ) u_route (
      .clk               (clk),
      .rst_n             (rst_n),
      .cfg_port_id       (cfg_port_id),
      .inp_rte_valid_s1  (inp_rte_valid_s1),
      .inp_rte_hdr_s1    (inp_rte_hdr_s1),
      .inp_rte_reroute_s1(inp_rte_reroute_s1),
      .rte_res_valid_s3  (rte_res_valid_s3),
      .rte_res_port_s3   (rte_res_port_s3),
      .rte_res_level_s3  (rte_res_level_s3),
      .rte_res_drop_s3   (rte_res_drop_s3),
      .rte_res_reason_s3 (rte_res_reason_s3),
      .rte_res_rw_s3     (rte_res_rw_s3),
      .rte_res_version_s3(rte_res_version_s3),
      .rte_res_same_s3   (rte_res_same_s3),
      .cfg_own_group     (cfg_own_group),
      .cfg_own_router    (cfg_own_router),
      .cfg_port_role     (cfg_port_role),
      .lnk_usable        (lnk_usable),
      .lnk_off           (lnk_off),
      .lnk_version       (lnk_version),
      .cfg_hop_limit     (cfg_hop_limit),
      .cfg_bank_state    (cfg_bank_state),
      .cfg_class_mode    (cfg_class_mode),
      .cfg_class_bias    (cfg_class_bias),
      .rte_occ_bc_q      (rte_occ_bc_q),
      .rte_hint_bc_q     (rte_hint_bc_q),
      .cfg_tbl_wr_valid  (cfg_tbl_wr_valid),
      .cfg_tbl_wr_sel    (cfg_tbl_wr_sel),
      .cfg_tbl_wr_bank   (cfg_tbl_wr_bank),
      .cfg_tbl_wr_index  (cfg_tbl_wr_index),
      .cfg_tbl_wr_data   (cfg_tbl_wr_data),
      .cfg_tbl_rd_valid  (cfg_tbl_rd_valid),
      .cfg_tbl_rd_sel    (cfg_tbl_rd_sel),
      .cfg_tbl_rd_bank   (cfg_tbl_rd_bank),
      .cfg_tbl_rd_index  (cfg_tbl_rd_index),
      .rte_tbl_rd_valid_q(rte_tbl_rd_valid_q),
      .rte_tbl_rd_data_q (rte_tbl_rd_data_q),
      .rte_init_done_q   (rte_init_done_q),
      .rte_evt_valid_q   (rte_evt_valid_q),
      .rte_evt_code_q    (rte_evt_code_q)
  );

  // congestion hints from the neighbour
  rvr_inport_hint u_hint (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_link_s1       (ing_link_s1),
      .inp_rte_valid_s1  (inp_rte_valid_s1),
      .inp_rte_reroute_s1(inp_rte_reroute_s1),
      .inp_rte_hint_s1   (inp_rte_hdr_s1[HDR_RW_LSB+RW_HINT_LSB+:RW_HINT_BITS+RW_HINT_SLOT_BITS]),
      .cfg_own_role      (cfg_port_role[cfg_port_id*ROLE_BITS+:ROLE_BITS]),
      .cfg_hint_age      (cfg_hint_age),
      .inp_hint          (inp_hint)
  );

  // packets waiting for their route

  reg trk_valid_s2;
  reg trk_reroute_s2;
  reg [VC_BITS-1:0] trk_vc_s2;
  reg [LIST_BITS-1:0] trk_rr_list_s2;
  reg [BUF_ADDR_BITS-1:0] trk_slot_s2;
  reg trk_pool_s2;
  reg trk_fence_s2;
  reg [FENCE_CNT_BITS-1:0] trk_target_s2;
  reg trk_session_s2;
  reg [SESSION_BITS-1:0] trk_session_id_s2;
  reg [PORT_BITS-1:0] trk_old_port_s2;
  reg trk_old_epoch_s2;
  reg [HDR_BITS-1:0] trk_hdr_s2;
  reg trk_valid_s3;
  reg trk_reroute_s3;
  reg [VC_BITS-1:0] trk_vc_s3;
  reg [LIST_BITS-1:0] trk_rr_list_s3;
  reg [BUF_ADDR_BITS-1:0] trk_slot_s3;
  reg trk_pool_s3;
  reg trk_fence_s3;
  reg [FENCE_CNT_BITS-1:0] trk_target_s3;
  reg trk_session_s3;
  reg [SESSION_BITS-1:0] trk_session_id_s3;
  reg [PORT_BITS-1:0] trk_old_port_s3;
  reg trk_old_epoch_s3;
  reg [HDR_BITS-1:0] trk_hdr_s3;

  // input VC of each list
  wire [NLISTS*VC_BITS-1:0] trk_vc_table;

  genvar l;
  generate
    for (l = 0; l < NLISTS; l = l + 1) begin : g_list_vc
      localparam integer LIST_VC = (l < C0_BASE) ? (l / TILE_DIM) : (l - C0_BASE);
      assign trk_vc_table[l*VC_BITS+:VC_BITS] = LIST_VC[VC_BITS-1:0];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trk_valid_s2 <= 1'b0;
      trk_valid_s3 <= 1'b0;
    end else begin
      trk_valid_s2 <= inp_rte_valid_s1 && (inp_rte_reroute_s1 || ing_hdr_accept);
      trk_valid_s3 <= trk_valid_s2;
    end
  end

  always @(posedge clk) begin
    trk_reroute_s2 <= inp_rte_reroute_s1;
    trk_rr_list_s2 <= rr_list_s1;
    trk_hdr_s2 <= inp_rte_hdr_s1;
    if (inp_rte_reroute_s1) begin
      trk_vc_s2 <= trk_vc_table[rr_list_s1*VC_BITS+:VC_BITS];
      trk_slot_s2 <= rr_slot_s1;
      trk_pool_s2 <= rr_pool_s1;
      trk_fence_s2 <= rr_fence_s1;
      trk_target_s2 <= rr_target_s1;
      trk_session_s2 <= rr_session_s1;
      trk_session_id_s2 <= rr_session_id_s1;
    end else begin
      trk_vc_s2 <= ing_wr_vc;
      trk_slot_s2 <= buf_wr_slot;
      trk_pool_s2 <= ing_hdr_pool;
      trk_fence_s2 <= ing_fence;
      trk_target_s2 <= ing_target;
      trk_session_s2 <= ing_session;
      trk_session_id_s2 <= ses_id;
    end
    trk_old_port_s2 <= rr_port_s1;
    trk_old_epoch_s2 <= rr_epoch_s1;
    trk_reroute_s3 <= trk_reroute_s2;
    trk_vc_s3 <= trk_vc_s2;
    trk_rr_list_s3 <= trk_rr_list_s2;
    trk_slot_s3 <= trk_slot_s2;
    trk_pool_s3 <= trk_pool_s2;
    trk_fence_s3 <= trk_fence_s2;
    trk_target_s3 <= trk_target_s2;
    trk_session_s3 <= trk_session_s2;
    trk_session_id_s3 <= trk_session_id_s2;
    trk_old_port_s3 <= trk_old_port_s2;
    trk_old_epoch_s3 <= trk_old_epoch_s2;
    trk_hdr_s3 <= trk_hdr_s2;
  end

  // result: append, or update a class 0 head in place
  wire trk_done = trk_valid_s3 && rte_res_valid_s3;
  wire trk_class0 = (trk_hdr_s3[HDR_CLASS_LSB+:HDR_CLASS_BITS] == 2'd0);
  wire [LIST_BITS-1:0] trk_vc_wide = {{(LIST_BITS - VC_BITS) {1'b0}}, trk_vc_s3};
  wire [LIST_BITS-1:0] trk_col_wide = {
    {(LIST_BITS - TILE_BITS) {1'b0}}, rte_res_port_s3[TILE_BITS-1:0]
  };
  wire [LIST_BITS-1:0] trk_list = trk_class0 ? C0_BASE[LIST_BITS-1:0] + trk_vc_wide :
      (trk_vc_wide << TILE_BITS) + trk_col_wide;
  wire trk_in_place = trk_reroute_s3 && trk_class0;
  wire [SEG_BITS-1:0] ord_tag;
  wire [VCS*SEG_BITS-1:0] ord_segment_q;
  wire [VCS*FENCE_CNT_BITS-1:0] ord_gone_q;
  reg [DESC_BITS-1:0] trk_desc;

  always @(*) begin
    trk_desc = {DESC_BITS{1'b0}};
    trk_desc[DESC_HDR_LSB+:HDR_BITS] = trk_hdr_s3;
    trk_desc[DESC_PORT_LSB+:PORT_BITS] = rte_res_port_s3;
    trk_desc[DESC_LEVEL_LSB+:DESC_LEVEL_BITS] = rte_res_level_s3;
    trk_desc[DESC_RW_LSB+:HDR_RW_BITS] = rte_res_rw_s3;
    trk_desc[DESC_TAG_LSB+:SEG_BITS] = ord_tag;
    trk_desc[DESC_DROP_BIT] = rte_res_drop_s3;
    trk_desc[DESC_REASON_LSB+:EVT_BITS] = rte_res_reason_s3;
    trk_desc[DESC_POOL_BIT] = trk_pool_s3;
    trk_desc[DESC_FENCE_BIT] = trk_fence_s3;
    trk_desc[DESC_TARGET_LSB+:FENCE_CNT_BITS] = trk_target_s3;
    trk_desc[DESC_SESSION_BIT] = trk_session_s3;
    trk_desc[DESC_SESSION_LSB+:SESSION_BITS] = trk_session_id_s3;
  end

  // route notices, registered once
  wire lst_drop_fwd_q;
  wire [PORT_BITS-1:0] lst_drop_port_q;
  wire lst_drop_epoch_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inp_rn_add_valid_q <= 1'b0;
      inp_rn_sub_valid_q <= 1'b0;
      inp_rn_dis_valid_q <= 1'b0;
    end else begin
      inp_rn_add_valid_q <= trk_done && !rte_res_drop_s3;
      inp_rn_sub_valid_q <= trk_done && trk_reroute_s3;
      inp_rn_dis_valid_q <= lst_drop_valid_q && lst_drop_fwd_q;
    end
  end

  always @(posedge clk) begin
    inp_rn_add_port_q  <= rte_res_port_s3;
    inp_rn_add_epoch_q <= rte_res_rw_s3[RW_EPOCH_BIT];
    inp_rn_sub_port_q  <= trk_old_port_s3;
    inp_rn_sub_epoch_q <= trk_old_epoch_s3;
    inp_rn_dis_port_q  <= lst_drop_port_q;
    inp_rn_dis_epoch_q <= lst_drop_epoch_q;
  end

  // class 0 segments and remap fence counts
  wire lst_out_valid_s5;
  wire lst_out_fill_s5;
  wire lst_out_head_s5;
  wire [VC_BITS-1:0] lst_out_vc_s5;
  wire [HDR_CLASS_BITS-1:0] lst_out_class_s5;

  rvr_inport_order #(
      .RADIX(RADIX)
  ) u_order (
      .clk(clk),
      .rst_n(rst_n),
      .lnk_version(lnk_version),
      .cfg_bank_state(cfg_bank_state),
      .cfg_own_group(cfg_own_group),
      .cfg_own_router(cfg_own_router),
      .trk_c0_valid(trk_done && trk_class0),
      .trk_c0_vc(trk_vc_s3),
      .trk_c0_version(rte_res_version_s3),
      .trk_c0_bank(rte_res_rw_s3[RW_EPOCH_BIT]),
      .trk_c0_same(rte_res_same_s3),
      .ord_tag(ord_tag),
      .ord_segment_q(ord_segment_q),
      .ing_c0_valid(ing_c0_accept),
      .ing_c0_vc(ing_wr_vc),
      .ord_arrived_q(ord_arrived_q),
      .dep_c0(dep_c0),
      .lst_c0_drop_valid_q(lst_drop_valid_q && lst_drop_c0_q),
      .lst_c0_drop_vc_q(lst_drop_vc_q),
      .lst_c0_launch_s5   (lst_out_valid_s5 && !lst_rd_hold && lst_out_head_s5 &&
                           !lst_out_fill_s5 && lst_out_class_s5 == 2'd0),
      .lst_launch_vc_s5(lst_out_vc_s5),
      .ord_gone_q(ord_gone_q)
  );

  // Descriptor store, indexed by the header slot. An update in place is written too,
  // because a second re-route of the same head reads its old port from here.
  wire lst_rf_re;
  wire [BUF_ADDR_BITS-1:0] lst_rf_raddr;
  wire [DESC_BITS-1:0] rf_rdata;

  rvr_rf_1r1w #(
      .DEPTH(BUF_FLITS),
      .WIDTH(DESC_BITS)
  ) u_desc (
      .clk  (clk),
      .we   (trk_done),
      .waddr(trk_slot_s3),
      .wdata(trk_desc),
      .re   (lst_rf_re),
      .raddr(lst_rf_raddr),
      .rdata(rf_rdata)
  );

  // lists and read scheduler

  wire lst_rr_cand_valid;
  wire [LIST_BITS-1:0] lst_rr_cand_list;
  wire [BUF_ADDR_BITS-1:0] lst_rr_cand_slot;
  wire rr_mark_valid;
  wire [LIST_BITS-1:0] rr_mark_list;
  wire rr_rf_req;
  wire [BUF_ADDR_BITS-1:0] rr_rf_slot;
  wire lst_rr_rf_ack;
  wire rr_pop_valid;
  wire [LIST_BITS-1:0] rr_pop_list;
  wire lst_rr_pop_ack;
  wire lst_out_tail_s5;
  wire lst_out_stomp_s5;
  wire [TILE_BITS-1:0] lst_out_col_s5;
  wire [TILE_BITS-1:0] lst_out_orow_s5;
  wire [RW_PHASE_BITS-1:0] lst_out_level_s5;
  wire lst_out_pool_s5;
  wire [HDR_RW_BITS-1:0] lst_out_rw_s5;
  wire lst_ret_valid_q;
  wire lst_ret_pool_q;
  wire [VC_BITS-1:0] lst_ret_vc_q;
  wire [EVT_CODES*EVT_INC_BITS-1:0] lst_evt_inc_q;

  rvr_inport_lists #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_lists (
      .clk               (clk),
      .rst_n             (rst_n),
      .trk_ap_valid      (trk_done && !trk_in_place),
      .trk_ap_list       (trk_list),
      .trk_ap_slot       (trk_slot_s3),
      .trk_ap_desc       (trk_desc),
      .trk_up_valid      (trk_done && trk_in_place),
      .trk_up_list       (trk_rr_list_s3),
      .trk_up_desc       (trk_desc),
      .lst_rf_re         (lst_rf_re),
      .lst_rf_raddr      (lst_rf_raddr),
      .rf_rdata          (rf_rdata),
      .lst_rr_cand_valid (lst_rr_cand_valid),
      .lst_rr_cand_list  (lst_rr_cand_list),
      .lst_rr_cand_slot  (lst_rr_cand_slot),
      .rr_mark_valid     (rr_mark_valid),
      .rr_mark_list      (rr_mark_list),
      .rr_rf_req         (rr_rf_req),
      .rr_rf_slot        (rr_rf_slot),
      .lst_rr_rf_ack     (lst_rr_rf_ack),
      .rr_pop_valid      (rr_pop_valid),
      .rr_pop_list       (rr_pop_list),
      .lst_rr_pop_ack    (lst_rr_pop_ack),
      .ev_link_valid     (ev_link_valid_q),
      .ev_link_vc        (ev_link_vc_q),
      .ev_link_prev      (ev_link_prev_q),
      .ev_link_new       (ev_link_new_q),
      .ev_link_tail      (ev_link_tail_q),
      .ev_link_stomp     (ev_link_stomp_q),
      .ev_link_crcbad    (ev_link_crcbad_q),
      .ev_link_cut       (ev_link_cut_q),
      .ev_cut_valid      (ev_cut_valid_q),
      .ev_cut_slot       (ev_cut_slot_q),
      .ev_bad_valid      (ev_bad_valid_q),
      .ev_bad_slot       (ev_bad_slot_q),
      .ev_bad_value      (ev_bad_value_q),
      .buf_force_valid   (buf_force_valid),
      .buf_force_bank    (buf_force_bank),
      .buf_keep_off      (buf_keep_off),
      .ing_wr_valid      (ing_wr_valid),
      .rdo_valid_q       (rdo_valid_q),
      .buf_copy_hit      (buf_copy_hit),
      .lst_rd_valid      (lst_rd_valid),
      .lst_rd_slot       (lst_rd_slot),
      .lst_rd_hold       (lst_rd_hold),
      .lst_rd_early      (lst_rd_early),
      .lst_lk_slot       (lst_lk_slot),
      .buf_lk_next       (buf_lk_next),
      .buf_lk_nextv      (buf_lk_nextv),
      .buf_lk_tail       (buf_lk_tail),
      .buf_lk_stomp      (buf_lk_stomp),
      .buf_lk_crcbad     (buf_lk_crcbad),
      .buf_lk_cut        (buf_lk_cut),
      .lst_lk_head_slot  (lst_lk_head_slot),
      .buf_lk_head_next  (buf_lk_head_next),
      .buf_lk_head_nextv (buf_lk_head_nextv),
      .buf_lk_head_tail  (buf_lk_head_tail),
      .buf_lk_head_stomp (buf_lk_head_stomp),
      .buf_lk_head_crcbad(buf_lk_head_crcbad),
      .buf_lk_head_cut   (buf_lk_head_cut),
      .lst_free_valid    (lst_free_valid),
      .lst_free_slot     (lst_free_slot),
      .lnk_usable        (lnk_live),
      .ord_segment_q     (ord_segment_q),
      .ses_opened_q      (ses_opened_q),
      .ses_pending_q     (ses_pending_q),
      .ord_gone_q        (ord_gone_q),
      .dep_c0            (dep_c0),
      .til_rcrd_valid    (til_rcrd_valid),
      .til_rcrd_vc       (til_rcrd_vc),
      .til_rcrd_pool     (til_rcrd_pool),
      .lst_out_valid_s5  (lst_out_valid_s5),
      .lst_out_fill_s5   (lst_out_fill_s5),
      .lst_out_head_s5   (lst_out_head_s5),
      .lst_out_tail_s5   (lst_out_tail_s5),
      .lst_out_stomp_s5  (lst_out_stomp_s5),
      .lst_out_col_s5    (lst_out_col_s5),
      .lst_out_orow_s5   (lst_out_orow_s5),
      .lst_out_vc_s5     (lst_out_vc_s5),
      .lst_out_level_s5  (lst_out_level_s5),
      .lst_out_class_s5  (lst_out_class_s5),
      .lst_out_pool_s5   (lst_out_pool_s5),
      .lst_out_rw_s5     (lst_out_rw_s5),
      .lst_ret_valid_q   (lst_ret_valid_q),
      .lst_ret_pool_q    (lst_ret_pool_q),
      .lst_ret_vc_q      (lst_ret_vc_q),
      .lst_drop_valid_q  (lst_drop_valid_q),
      .lst_drop_vc_q     (lst_drop_vc_q),
      .lst_drop_c0_q     (lst_drop_c0_q),
      .lst_drop_fwd_q    (lst_drop_fwd_q),
      .lst_drop_port_q   (lst_drop_port_q),
      .lst_drop_epoch_q  (lst_drop_epoch_q),
      .lst_evt_inc_q     (lst_evt_inc_q)
  );

  rvr_inport_reroute #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_reroute (
      .clk              (clk),
      .rst_n            (rst_n),
      .lst_rr_cand_valid(lst_rr_cand_valid),
      .lst_rr_cand_list (lst_rr_cand_list),
      .lst_rr_cand_slot (lst_rr_cand_slot),
      .rr_mark_valid    (rr_mark_valid),
      .rr_mark_list     (rr_mark_list),
      .rr_rf_req        (rr_rf_req),
      .rr_rf_slot       (rr_rf_slot),
      .lst_rr_rf_ack    (lst_rr_rf_ack),
      .rf_rdata         (rf_rdata),
      .rr_pop_valid     (rr_pop_valid),
      .rr_pop_list      (rr_pop_list),
      .lst_rr_pop_ack   (lst_rr_pop_ack),
      .ing_pin_hdr      (ing_pin_hdr),
      .rr_issue         (rr_issue),
      .rr_desc          (rr_desc),
      .rr_list          (rr_list),
      .rr_slot          (rr_slot)
  );

  // output stage, for a flit read from the SRAM
  wire rd_go = lst_out_valid_s5 && !lst_rd_hold;
  wire rd_late = rd_go && !lst_rd_early;
  reg rdo_fill_q;
  reg rdo_head_q;
  reg rdo_tail_q;
  reg rdo_stomp_q;
  reg [TILE_BITS-1:0] rdo_col_q;
  reg [TILE_BITS-1:0] rdo_orow_q;
  reg [VC_BITS-1:0] rdo_vc_q;
  reg [RW_PHASE_BITS-1:0] rdo_level_q;
  reg [HDR_CLASS_BITS-1:0] rdo_class_q;
  reg rdo_pool_q;
  reg [HDR_RW_BITS-1:0] rdo_rw_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rdo_valid_q <= 1'b0;
    end else begin
      rdo_valid_q <= rd_late;
    end
  end

  always @(posedge clk) begin
    if (rd_late) begin
      rdo_fill_q  <= lst_out_fill_s5;
      rdo_head_q  <= lst_out_head_s5;
      rdo_tail_q  <= lst_out_tail_s5;
      rdo_stomp_q <= lst_out_stomp_s5;
      rdo_col_q   <= lst_out_col_s5;
      rdo_orow_q  <= lst_out_orow_s5;
      rdo_vc_q    <= lst_out_vc_s5;
      rdo_level_q <= lst_out_level_s5;
      rdo_class_q <= lst_out_class_s5;
      rdo_pool_q  <= lst_out_pool_s5;
      rdo_rw_q    <= lst_out_rw_s5;
    end
  end

  // header rewrite and row bus register
  // The row bus takes the output stage's flit, or else an early flit of the read
  // register. The early path is used only with the output stage empty.
  wire row_fill = rdo_valid_q ? rdo_fill_q : lst_out_fill_s5;
  wire row_head = rdo_valid_q ? rdo_head_q : lst_out_head_s5;
  wire [FLIT_BITS-1:0] row_raw = rdo_valid_q ? buf_rd_data : buf_copy_data;
  wire [FLIT_BITS-1:0] rdo_data = row_fill ? {FLIT_BITS{1'b0}} : row_raw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      inp_row_valid_s6 <= 1'b0;
    end else begin
      inp_row_valid_s6 <= rdo_valid_q || lst_rd_early;
    end
  end

  always @(posedge clk) begin
    if (rdo_valid_q || lst_rd_early) begin
      inp_row_data_s6 <= rdo_data;
      if (row_head) begin
        inp_row_data_s6[HDR_RW_LSB+:HDR_RW_BITS] <= rdo_valid_q ? rdo_rw_q : lst_out_rw_s5;
      end
      inp_row_col_s6   <= rdo_valid_q ? rdo_col_q : lst_out_col_s5;
      inp_row_orow_s6  <= rdo_valid_q ? rdo_orow_q : lst_out_orow_s5;
      inp_row_vc_s6    <= rdo_valid_q ? rdo_vc_q : lst_out_vc_s5;
      inp_row_level_s6 <= rdo_valid_q ? rdo_level_q : lst_out_level_s5;
      inp_row_class_s6 <= rdo_valid_q ? rdo_class_q : lst_out_class_s5;
      inp_row_head_s6  <= row_head;
      inp_row_tail_s6  <= rdo_valid_q ? rdo_tail_q : lst_out_tail_s5;
      inp_row_stomp_s6 <= rdo_valid_q ? rdo_stomp_q : lst_out_stomp_s5;
      inp_row_pool_s6  <= rdo_valid_q ? rdo_pool_q : lst_out_pool_s5;
    end
  end

  // credits and packet counts
  // A held read keeps its slot, so its credit waits as well.
  wire lst_ret_now = lst_ret_valid_q && !lst_rd_hold;

  rvr_inport_credit #(
      .RADIX    (RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_credit (
      .clk             (clk),
      .rst_n           (rst_n),
      .ing_link_s1     (ing_link_s1),
      .ing_link_rise   (ing_link_rise),
      .cfg_rsv_vc      (cfg_rsv_vc),
      .ing_alloc_valid (ing_alloc_valid),
      .ing_alloc_pool  (ing_alloc_pool),
      .ing_alloc_vc    (ing_alloc_vc),
      .ing_alloc_len   (ing_alloc_len),
      .lst_ret_valid_q (lst_ret_now),
      .lst_ret_pool_q  (lst_ret_pool_q),
      .lst_ret_vc_q    (lst_ret_vc_q),
      .ing_stray_valid (ing_stray_valid),
      .ing_stray_pool  (ing_stray_pool),
      .ing_stray_vc    (ing_stray_vc),
      .crd_rsv_free    (crd_rsv_free),
      .crd_sh_free     (crd_sh_free),
      .inp_crd_valid_q (inp_crd_valid_q),
      .inp_crd_vc_q    (inp_crd_vc_q),
      .inp_crd_pool_q  (inp_crd_pool_q),
      .inp_crd_count_q (inp_crd_count_q),
      .ing_hdr_accept  (ing_hdr_accept),
      .lst_drop_valid_q(lst_drop_valid_q),
      .lst_drop_vc_q   (lst_drop_vc_q),
      .dep_all         (dep_all),
      .inp_vc_empty_q  (inp_vc_empty_q)
  );

  // events

  reg [EVT_CODES*EVT_INC_BITS-1:0] rd_evt_inc;

  always @(*) begin
    rd_evt_inc = lst_evt_inc_q;
    if (trk_done && trk_reroute_s3) begin
      rd_evt_inc[EVT_REROUTE*EVT_INC_BITS+:EVT_INC_BITS] = EVT_ONE;
    end
  end

  rvr_inport_evtq u_ing_evq (
      .clk        (clk),
      .rst_n      (rst_n),
      .evq_inc    (ing_evt_inc),
      .evq_valid_q(inp_ing_evt_valid_q),
      .evq_code_q (inp_ing_evt_code_q)
  );

  rvr_inport_evtq u_rd_evq (
      .clk        (clk),
      .rst_n      (rst_n),
      .evq_inc    (rd_evt_inc),
      .evq_valid_q(inp_rd_evt_valid_q),
      .evq_code_q (inp_rd_evt_code_q)
  );

endmodule
