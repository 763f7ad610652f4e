// Rovuma-RTR router top level.
// We connect RADIX input ports, a TILE_DIM x TILE_DIM array of tiles, RADIX output
// ports, the departure network and the control plane. The only logic here is the
// reset synchronizer and the re-packing of the tile buses, which cross from
// row-major (tile, lane) order to the per-port order the units expect.

module rvr_router #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    clk,
    rst_n,
    rvr_in_flit_valid,
    rvr_in_flit_data,
    rvr_in_flit_vc,
    rvr_in_flit_head,
    rvr_in_flit_tail,
    rvr_in_flit_pool,
    rvr_in_flit_stomp,
    rvr_in_crd_valid,
    rvr_in_crd_vc,
    rvr_in_crd_pool,
    rvr_in_crd_count,
    rvr_in_vc_empty,
    rvr_out_flit_valid,
    rvr_out_flit_data,
    rvr_out_flit_vc,
    rvr_out_flit_head,
    rvr_out_flit_tail,
    rvr_out_flit_pool,
    rvr_out_flit_stomp,
    rvr_out_crd_valid,
    rvr_out_crd_vc,
    rvr_out_crd_pool,
    rvr_out_crd_count,
    rvr_out_vc_empty,
    rvr_link_up,
    rvr_link_en,
    rvr_axi_awvalid,
    rvr_axi_awready,
    rvr_axi_awaddr,
    rvr_axi_awprot,
    rvr_axi_wvalid,
    rvr_axi_wready,
    rvr_axi_wdata,
    rvr_axi_wstrb,
    rvr_axi_bvalid,
    rvr_axi_bready,
    rvr_axi_bresp,
    rvr_axi_arvalid,
    rvr_axi_arready,
    rvr_axi_araddr,
    rvr_axi_arprot,
    rvr_axi_rvalid,
    rvr_axi_rready,
    rvr_axi_rdata,
    rvr_axi_rresp,
    rvr_irq_error,
    rvr_irq_link,
    rvr_irq_reconfig
);

  `include "rvr_defs.vh"
  `include "rvr_sizes.vh"
  `include "rvr_regs.vh"

  localparam integer AXI_PROT_BITS = 3;
  localparam integer AXI_RESP_BITS = 2;

  input wire clk;
  input wire rst_n;

  // receive channels
  input wire [RADIX-1:0] rvr_in_flit_valid;
  input wire [RADIX*FLIT_BITS-1:0] rvr_in_flit_data;
  input wire [RADIX*VC_BITS-1:0] rvr_in_flit_vc;
  input wire [RADIX-1:0] rvr_in_flit_head;
  input wire [RADIX-1:0] rvr_in_flit_tail;
  input wire [RADIX-1:0] rvr_in_flit_pool;
  input wire [RADIX-1:0] rvr_in_flit_stomp;
  output wire [RADIX-1:0] rvr_in_crd_valid;
  output wire [RADIX*VC_BITS-1:0] rvr_in_crd_vc;
  output wire [RADIX-1:0] rvr_in_crd_pool;
  output wire [RADIX*CRD_COUNT_BITS-1:0] rvr_in_crd_count;
  output wire [RADIX*VCS-1:0] rvr_in_vc_empty;

  // transmit channels
  output wire [RADIX-1:0] rvr_out_flit_valid;
  output wire [RADIX*FLIT_BITS-1:0] rvr_out_flit_data;
  output wire [RADIX*VC_BITS-1:0] rvr_out_flit_vc;
  output wire [RADIX-1:0] rvr_out_flit_head;
  output wire [RADIX-1:0] rvr_out_flit_tail;
  output wire [RADIX-1:0] rvr_out_flit_pool;
  output wire [RADIX-1:0] rvr_out_flit_stomp;
  input wire [RADIX-1:0] rvr_out_crd_valid;
  input wire [RADIX*VC_BITS-1:0] rvr_out_crd_vc;
  input wire [RADIX-1:0] rvr_out_crd_pool;
  input wire [RADIX*CRD_COUNT_BITS-1:0] rvr_out_crd_count;
  input wire [RADIX*VCS-1:0] rvr_out_vc_empty;

  // link state
  input wire [RADIX-1:0] rvr_link_up;
  output wire [RADIX-1:0] rvr_link_en;

  // control port
  input wire rvr_axi_awvalid;
  output wire rvr_axi_awready;
  input wire [AXI_ADDR_BITS-1:0] rvr_axi_awaddr;
  input wire [AXI_PROT_BITS-1:0] rvr_axi_awprot;
  input wire rvr_axi_wvalid;
  output wire rvr_axi_wready;
  input wire [AXI_DATA_BITS-1:0] rvr_axi_wdata;
  input wire [AXI_DATA_BITS/8-1:0] rvr_axi_wstrb;
  output wire rvr_axi_bvalid;
  input wire rvr_axi_bready;
  output wire [AXI_RESP_BITS-1:0] rvr_axi_bresp;
  input wire rvr_axi_arvalid;
  output wire rvr_axi_arready;
  input wire [AXI_ADDR_BITS-1:0] rvr_axi_araddr;
  input wire [AXI_PROT_BITS-1:0] rvr_axi_arprot;
  output wire rvr_axi_rvalid;
  input wire rvr_axi_rready;
  output wire [AXI_DATA_BITS-1:0] rvr_axi_rdata;
  output wire [AXI_RESP_BITS-1:0] rvr_axi_rresp;

  // interrupts
  output wire rvr_irq_error;
  output wire rvr_irq_link;
  output wire rvr_irq_reconfig;

  localparam integer TILES = TILE_DIM * TILE_DIM;
  localparam integer LANES = TILES * TILE_DIM;
  localparam integer DEP_BITS = PORT_BITS + 1;
  localparam integer QL_BITS = 4;
  localparam integer MAP_BITS = CLASSES * LEVELS * VC_BITS;

  // reset
  // Every unit instance takes its reset from a release flop of its own, which can be
  // placed beside it, so that the top level times recovery and removal at each unit.
  localparam integer RST_CTRL = 0;
  localparam integer RST_RECONF = 1;
  localparam integer RST_COUNT = 2;
  localparam integer RST_BCAST = 3;
  localparam integer RST_DEPART = 4;
  localparam integer RST_INPORT = 5;
  localparam integer RST_OUTPORT = RST_INPORT + RADIX;
  localparam integer RST_TILE = RST_OUTPORT + RADIX;
  localparam integer RST_COPIES = RST_TILE + TILES;

  wire [RST_COPIES-1:0] rst_n_unit;

  rvr_reset_sync #(
      .COPIES(RST_COPIES)
  ) u_reset_sync (
      .clk(clk),
      .rst_n_in(rst_n),
      .rst_n_out(rst_n_unit)
  );

  // configuration broadcast
  wire [9:0] cfg_own_group_q;
  wire [4:0] cfg_own_router_q;
  wire [RADIX*ROLE_BITS-1:0] lnk_role_q;
  wire [3:0] cfg_hop_limit_q;
  wire [RADIX*VCS-1:0] cfg_rsv_vc_q;
  wire [RADIX*MAP_BITS-1:0] cfg_vc_map_q;
  wire [BANKS*BANK_STATE_BITS-1:0] cfg_bank_state_q;
  wire [RADIX-1:0] cfg_link_en_q;
  wire [RADIX-1:0] lnk_usable_q;
  wire [RADIX-1:0] lnk_live_q;
  wire [VERSION_BITS-1:0] lnk_version_q;

  wire cfg_tbl_wr_valid;
  wire [TBL_SEL_BITS-1:0] cfg_tbl_wr_sel;
  wire cfg_tbl_wr_bank;
  wire [GROUP_IDX_BITS-1:0] cfg_tbl_wr_index;
  wire [TBL_DATA_BITS-1:0] cfg_tbl_wr_data;
  wire cfg_tbl_rd_valid;
  wire [TBL_SEL_BITS-1:0] cfg_tbl_rd_sel;
  wire cfg_tbl_rd_bank;
  wire [GROUP_IDX_BITS-1:0] cfg_tbl_rd_index;

  // per-port status and events
  wire [RADIX-1:0] rte_tbl_rd_valid_q;
  wire [RADIX*TBL_DATA_BITS-1:0] rte_tbl_rd_data_q;
  wire [RADIX-1:0] rte_init_done_q;
  wire [RADIX-1:0] inp_ing_evt_valid_q;
  wire [RADIX*EVT_BITS-1:0] inp_ing_evt_code_q;
  wire [RADIX-1:0] inp_rd_evt_valid_q;
  wire [RADIX*EVT_BITS-1:0] inp_rd_evt_code_q;
  wire [RADIX-1:0] rte_evt_valid_q;
  wire [RADIX*EVT_BITS-1:0] rte_evt_code_q;
  wire [RADIX-1:0] out_evt_valid_q;
  wire [RADIX*EVT_BITS-1:0] out_evt_code_q;
  wire [RADIX*VCS-1:0] out_vc_empty_q;

  // row bus lanes, per input port
  wire [RADIX-1:0] inp_row_valid_s6;
  wire [RADIX*FLIT_BITS-1:0] inp_row_data_s6;
  wire [RADIX*TILE_BITS-1:0] inp_row_col_s6;
  wire [RADIX*TILE_BITS-1:0] inp_row_orow_s6;
  wire [RADIX*VC_BITS-1:0] inp_row_vc_s6;
  wire [RADIX*2-1:0] inp_row_level_s6;
  wire [RADIX*2-1:0] inp_row_class_s6;
  wire [RADIX-1:0] inp_row_head_s6;
  wire [RADIX-1:0] inp_row_tail_s6;
  wire [RADIX-1:0] inp_row_stomp_s6;
  wire [RADIX-1:0] inp_row_pool_s6;

  // row pool credits, tile-major: lane (tile, i) at index tile*TILE_DIM + i
  wire [LANES-1:0] til_rcrd_valid_q;
  wire [LANES*VC_BITS-1:0] til_rcrd_vc_q;
  wire [LANES-1:0] til_rcrd_pool_q;

  // column channels, tile-major: channel (tile, j) at index tile*TILE_DIM + j
  wire [LANES-1:0] til_col_valid_s8;
  wire [LANES*FLIT_BITS-1:0] til_col_data_s8;
  wire [LANES-1:0] til_col_head_s8;
  wire [LANES-1:0] til_col_tail_s8;
  wire [LANES-1:0] til_col_stomp_s8;
  wire [LANES*QL_BITS-1:0] til_col_ql_s8;
  wire [LANES-1:0] til_col_pool_s8;
  wire [LANES*PORT_BITS-1:0] til_col_inport_s8;
  wire [LANES*VC_BITS-1:0] til_col_invc_s8;

  // column pool credits, port-major: output q, tile row r at index q*TILE_DIM + r
  wire [LANES-1:0] out_ccrd_valid_q;
  wire [LANES*QL_BITS-1:0] out_ccrd_ql_q;
  wire [LANES-1:0] out_ccrd_pool_q;

  // statistics and credit excess
  wire [RADIX-1:0] out_crd_excess_q;

  // departure notices
  wire [RADIX-1:0] out_dep_valid_q;
  wire [RADIX*PORT_BITS-1:0] out_dep_inport_q;
  wire [RADIX*VC_BITS-1:0] out_dep_invc_q;
  wire [RADIX-1:0] out_dep_class0_q;
  wire [RADIX*VCS*DEP_BITS-1:0] dep_all_q;
  wire [RADIX*VCS*DEP_BITS-1:0] dep_c0_q;

  // reconfiguration
  wire [RADIX-1:0] lnk_off_q;
  wire [QUIESCE_BITS-1:0] cfg_quiesce_q;
  wire [RADIX*CRD_COUNT_BITS-1:0] cfg_ds_shared_q;
  wire [RADIX*VCS-1:0] cfg_ds_rsv_q;
  wire cfg_bus_wr_valid;
  wire [15:2] cfg_bus_wr_addr;
  wire [31:0] cfg_bus_wr_data;
  wire [3:0] cfg_bus_wr_strb;
  wire [15:2] cfg_bus_rd_addr;
  wire rcf_wr_hit;
  wire [1:0] rcf_wr_resp;
  wire rcf_rd_hit;
  wire [31:0] rcf_rd_data;
  wire rcf_busy_q;
  wire [RADIX-1:0] rcf_hold_q;
  wire [QL_BITS-1:0] rcf_entry_q;
  wire [RADIX-1:0] rcf_fence_set_q;
  wire [VC_BITS-1:0] rcf_fence_vc_q;
  wire rcf_map_wr_valid_q;
  wire [PORT_BITS-1:0] rcf_map_wr_port_q;
  wire [VC_BITS-1:0] rcf_map_wr_vc_q;
  wire rcf_irq_abort_q;
  wire rcf_irq_done_q;
  wire rcf_irq_peer_q;

  // role change and route counts
  wire cfg_role_start;
  wire [PORT_BITS-1:0] cfg_role_port;
  wire [ROLE_BITS-1:0] cfg_role_role;
  wire cfg_role_refused;
  wire rcf_role_busy_q;
  wire [RADIX-1:0] rcf_role_pend_q;
  wire rcf_role_wr_valid_q;
  wire [PORT_BITS-1:0] rcf_role_wr_port_q;
  wire [ROLE_BITS-1:0] rcf_role_wr_role_q;
  wire rcf_irq_role_done_q;
  wire rcf_irq_role_abort_q;
  wire [RADIX-1:0] inp_rn_add_valid_q;
  wire [RADIX*PORT_BITS-1:0] inp_rn_add_port_q;
  wire [RADIX-1:0] inp_rn_add_epoch_q;
  wire [RADIX-1:0] inp_rn_sub_valid_q;
  wire [RADIX*PORT_BITS-1:0] inp_rn_sub_port_q;
  wire [RADIX-1:0] inp_rn_sub_epoch_q;
  wire [RADIX-1:0] inp_rn_dis_valid_q;
  wire [RADIX*PORT_BITS-1:0] inp_rn_dis_port_q;
  wire [RADIX-1:0] inp_rn_dis_epoch_q;
  wire [RADIX-1:0] out_hdr_pick_q;
  wire [RADIX-1:0] out_hdr_epoch_q;
  wire [RADIX-1:0] cnt_port_busy_q;
  wire [1:0] cnt_epoch_busy_q;
  wire [RADIX*QL_BITS*LEVELS-1:0] out_ql_active;
  wire [RADIX*VCS-1:0] out_rsv_seen_q;
  wire [RADIX*LEVELS-1:0] out_fence_q;
  wire [RADIX*LEVELS*VC_BITS-1:0] out_fence_vc_q;
  wire [RADIX-1:0] out_idle_q;
  wire [RADIX-1:0] inp_row_epoch_s6;
  // adaptive selection
  wire [CLASSES*MODE_BITS-1:0] cfg_class_mode_q;
  wire [CLASSES*BIAS_BITS-1:0] cfg_class_bias_q;
  wire [HINT_AGE_BITS-1:0] cfg_hint_age_q;
  wire cfg_hint_send_q;
  wire [3*OCC_LIMIT_BITS-1:0] cfg_occ_thresh_q;
  wire [RADIX*SLOT_BITS-1:0] cfg_port_slot_q;
  wire [RADIX*OCC_VEC_BITS-1:0] out_occ_q;
  wire [RADIX*HINT_VEC_BITS-1:0] inp_hint;
  wire [RADIX*OCC_VEC_BITS-1:0] rte_occ_bc_q;
  wire [RADIX*HINT_VEC_BITS-1:0] rte_hint_bc_q;
  wire [HINT_VEC_BITS-1:0] rte_slot_hint_q;

  // A port whose input has four class 0 sessions pending stays down until one opens.
  wire [RADIX-1:0] inp_ses_block_q;

  assign rvr_link_en = cfg_link_en_q & ~inp_ses_block_q;

  // control plane
  rvr_ctrl #(
      .RADIX(RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_ctrl (
      .clk(clk),
      .rst_n(rst_n_unit[RST_CTRL]),
      .rvr_axi_awvalid(rvr_axi_awvalid),
      .rvr_axi_awready(rvr_axi_awready),
      .rvr_axi_awaddr(rvr_axi_awaddr),
      .rvr_axi_awprot(rvr_axi_awprot),
      .rvr_axi_wvalid(rvr_axi_wvalid),
      .rvr_axi_wready(rvr_axi_wready),
      .rvr_axi_wdata(rvr_axi_wdata),
      .rvr_axi_wstrb(rvr_axi_wstrb),
      .rvr_axi_bvalid(rvr_axi_bvalid),
      .rvr_axi_bready(rvr_axi_bready),
      .rvr_axi_bresp(rvr_axi_bresp),
      .rvr_axi_arvalid(rvr_axi_arvalid),
      .rvr_axi_arready(rvr_axi_arready),
      .rvr_axi_araddr(rvr_axi_araddr),
      .rvr_axi_arprot(rvr_axi_arprot),
      .rvr_axi_rvalid(rvr_axi_rvalid),
      .rvr_axi_rready(rvr_axi_rready),
      .rvr_axi_rdata(rvr_axi_rdata),
      .rvr_axi_rresp(rvr_axi_rresp),
      .rvr_irq_error(rvr_irq_error),
      .rvr_irq_link(rvr_irq_link),
      .rvr_irq_reconfig(rvr_irq_reconfig),
      .rvr_link_up(rvr_link_up),
      .cfg_link_en_q(cfg_link_en_q),
      .cfg_own_group_q(cfg_own_group_q),
      .cfg_own_router_q(cfg_own_router_q),
      .lnk_role_q(lnk_role_q),
      .cfg_hop_limit_q(cfg_hop_limit_q),
      .cfg_class_mode_q(cfg_class_mode_q),
      .cfg_class_bias_q(cfg_class_bias_q),
      .cfg_hint_age_q(cfg_hint_age_q),
      .cfg_hint_send_q(cfg_hint_send_q),
      .cfg_occ_thresh_q(cfg_occ_thresh_q),
      .cfg_port_slot_q(cfg_port_slot_q),
      .cfg_rsv_vc_q(cfg_rsv_vc_q),
      .cfg_vc_map_q(cfg_vc_map_q),
      .cfg_bank_state_q(cfg_bank_state_q),
      .lnk_usable_q(lnk_usable_q),
      .lnk_live_q(lnk_live_q),
      .lnk_off_q(lnk_off_q),
      .lnk_version_q(lnk_version_q),
      .cfg_quiesce_q(cfg_quiesce_q),
      .cfg_ds_shared_q(cfg_ds_shared_q),
      .cfg_ds_rsv_q(cfg_ds_rsv_q),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .rcf_wr_hit(rcf_wr_hit),
      .rcf_wr_resp(rcf_wr_resp),
      .rcf_rd_hit(rcf_rd_hit),
      .rcf_rd_data(rcf_rd_data),
      .rcf_busy_q(rcf_busy_q),
      .rcf_map_wr_valid_q(rcf_map_wr_valid_q),
      .rcf_map_wr_port_q(rcf_map_wr_port_q),
      .rcf_map_wr_entry_q(rcf_entry_q),
      .rcf_map_wr_vc_q(rcf_map_wr_vc_q),
      .rcf_irq_abort_q(rcf_irq_abort_q),
      .rcf_irq_done_q(rcf_irq_done_q),
      .rcf_role_busy_q(rcf_role_busy_q),
      .rcf_role_pend_q(rcf_role_pend_q),
      .rcf_role_wr_valid_q(rcf_role_wr_valid_q),
      .rcf_role_wr_port_q(rcf_role_wr_port_q),
      .rcf_role_wr_role_q(rcf_role_wr_role_q),
      .cfg_role_start(cfg_role_start),
      .cfg_role_port(cfg_role_port),
      .cfg_role_role(cfg_role_role),
      .cfg_role_refused(cfg_role_refused),
      .rcf_irq_role_done_q(rcf_irq_role_done_q),
      .rcf_irq_role_abort_q(rcf_irq_role_abort_q),
      .rcf_irq_peer_q(rcf_irq_peer_q),
      .cfg_tbl_wr_valid(cfg_tbl_wr_valid),
      .cfg_tbl_wr_sel(cfg_tbl_wr_sel),
      .cfg_tbl_wr_bank(cfg_tbl_wr_bank),
      .cfg_tbl_wr_index(cfg_tbl_wr_index),
      .cfg_tbl_wr_data(cfg_tbl_wr_data),
      .cfg_tbl_rd_valid(cfg_tbl_rd_valid),
      .cfg_tbl_rd_sel(cfg_tbl_rd_sel),
      .cfg_tbl_rd_bank(cfg_tbl_rd_bank),
      .cfg_tbl_rd_index(cfg_tbl_rd_index),
      .rte_tbl_rd_valid_q(rte_tbl_rd_valid_q[0]),
      .rte_tbl_rd_data_q(rte_tbl_rd_data_q[0+:TBL_DATA_BITS]),
      .rte_init_done_q(&rte_init_done_q),
      .inp_ing_evt_valid_q(inp_ing_evt_valid_q),
      .inp_ing_evt_code_q(inp_ing_evt_code_q),
      .inp_rd_evt_valid_q(inp_rd_evt_valid_q),
      .inp_rd_evt_code_q(inp_rd_evt_code_q),
      .rte_evt_valid_q(rte_evt_valid_q),
      .rte_evt_code_q(rte_evt_code_q),
      .out_evt_valid_q(out_evt_valid_q),
      .out_evt_code_q(out_evt_code_q),
      .out_vc_empty_q(out_vc_empty_q),
      .rvr_in_flit_valid(rvr_in_flit_valid),
      .rvr_in_flit_head(rvr_in_flit_head),
      .rvr_out_flit_valid(rvr_out_flit_valid),
      .rvr_out_flit_head(rvr_out_flit_head),
      .out_crd_excess_q(out_crd_excess_q),
      .out_fence_q(out_fence_q)
  );

  genvar p;
  genvar t;
  genvar k;

  // input and output ports
  generate
    for (p = 0; p < RADIX; p = p + 1) begin : g_port
      localparam integer ROW = p >> TILE_BITS;
      localparam integer LANE = p & (TILE_DIM - 1);
      localparam integer COL = p & (TILE_DIM - 1);
      localparam [PORT_BITS-1:0] PORT_ID = p;

      wire [TILE_DIM-1:0] rcrd_valid;
      wire [TILE_DIM*VC_BITS-1:0] rcrd_vc;
      wire [TILE_DIM-1:0] rcrd_pool;

      wire [TILE_DIM-1:0] col_valid;
      wire [TILE_DIM*FLIT_BITS-1:0] col_data;
      wire [TILE_DIM-1:0] col_head;
      wire [TILE_DIM-1:0] col_tail;
      wire [TILE_DIM-1:0] col_stomp;
      wire [TILE_DIM*QL_BITS-1:0] col_ql;
      wire [TILE_DIM-1:0] col_pool;
      wire [TILE_DIM*PORT_BITS-1:0] col_inport;
      wire [TILE_DIM*VC_BITS-1:0] col_invc;

      assign inp_row_epoch_s6[p] = inp_row_data_s6[p*FLIT_BITS+HDR_RW_LSB+RW_EPOCH_BIT];

      // gather this input's row credits and this output's column channels
      for (k = 0; k < TILE_DIM; k = k + 1) begin : g_gather
        localparam integer RLANE = (ROW * TILE_DIM + k) * TILE_DIM + LANE;
        localparam integer CCHAN = (k * TILE_DIM + COL) * TILE_DIM + ROW;

        assign rcrd_valid[k] = til_rcrd_valid_q[RLANE];
        assign rcrd_vc[k*VC_BITS+:VC_BITS] = til_rcrd_vc_q[RLANE*VC_BITS+:VC_BITS];
        assign rcrd_pool[k] = til_rcrd_pool_q[RLANE];

        assign col_valid[k] = til_col_valid_s8[CCHAN];
        assign col_data[k*FLIT_BITS+:FLIT_BITS] = til_col_data_s8[CCHAN*FLIT_BITS+:FLIT_BITS];
        assign col_head[k] = til_col_head_s8[CCHAN];
        assign col_tail[k] = til_col_tail_s8[CCHAN];
        assign col_stomp[k] = til_col_stomp_s8[CCHAN];
        assign col_ql[k*QL_BITS+:QL_BITS] = til_col_ql_s8[CCHAN*QL_BITS+:QL_BITS];
        assign col_pool[k] = til_col_pool_s8[CCHAN];
        assign col_inport[k*PORT_BITS+:PORT_BITS] = til_col_inport_s8[CCHAN*PORT_BITS+:PORT_BITS];
        assign col_invc[k*VC_BITS+:VC_BITS] = til_col_invc_s8[CCHAN*VC_BITS+:VC_BITS];
      end

      rvr_inport #(
          .RADIX(RADIX),
          .BUF_FLITS(BUF_FLITS)
      ) u_inport (
          .clk(clk),
          .rst_n(rst_n_unit[RST_INPORT+p]),
          .cfg_port_id(PORT_ID),
          .rvr_link_up(rvr_link_up[p]),
          .rvr_in_flit_valid(rvr_in_flit_valid[p]),
          .rvr_in_flit_data(rvr_in_flit_data[p*FLIT_BITS+:FLIT_BITS]),
          .rvr_in_flit_vc(rvr_in_flit_vc[p*VC_BITS+:VC_BITS]),
          .rvr_in_flit_head(rvr_in_flit_head[p]),
          .rvr_in_flit_tail(rvr_in_flit_tail[p]),
          .rvr_in_flit_pool(rvr_in_flit_pool[p]),
          .rvr_in_flit_stomp(rvr_in_flit_stomp[p]),
          .inp_crd_valid_q(rvr_in_crd_valid[p]),
          .inp_crd_vc_q(rvr_in_crd_vc[p*VC_BITS+:VC_BITS]),
          .inp_crd_pool_q(rvr_in_crd_pool[p]),
          .inp_crd_count_q(rvr_in_crd_count[p*CRD_COUNT_BITS+:CRD_COUNT_BITS]),
          .inp_vc_empty_q(rvr_in_vc_empty[p*VCS+:VCS]),
          .inp_ses_block_q(inp_ses_block_q[p]),
          .inp_row_valid_s6(inp_row_valid_s6[p]),
          .inp_row_data_s6(inp_row_data_s6[p*FLIT_BITS+:FLIT_BITS]),
          .inp_row_col_s6(inp_row_col_s6[p*TILE_BITS+:TILE_BITS]),
          .inp_row_orow_s6(inp_row_orow_s6[p*TILE_BITS+:TILE_BITS]),
          .inp_row_vc_s6(inp_row_vc_s6[p*VC_BITS+:VC_BITS]),
          .inp_row_level_s6(inp_row_level_s6[p*2+:2]),
          .inp_row_class_s6(inp_row_class_s6[p*2+:2]),
          .inp_row_head_s6(inp_row_head_s6[p]),
          .inp_row_tail_s6(inp_row_tail_s6[p]),
          .inp_row_stomp_s6(inp_row_stomp_s6[p]),
          .inp_row_pool_s6(inp_row_pool_s6[p]),
          .til_rcrd_valid(rcrd_valid),
          .til_rcrd_vc(rcrd_vc),
          .til_rcrd_pool(rcrd_pool),
          .dep_all(dep_all_q[p*VCS*DEP_BITS+:VCS*DEP_BITS]),
          .dep_c0(dep_c0_q[p*VCS*DEP_BITS+:VCS*DEP_BITS]),
          .cfg_own_group(cfg_own_group_q),
          .cfg_own_router(cfg_own_router_q),
          .cfg_port_role(lnk_role_q),
          .lnk_usable(lnk_usable_q),
          .lnk_live(lnk_live_q),
          .lnk_off(lnk_off_q),
          .lnk_version(lnk_version_q),
          .cfg_hop_limit(cfg_hop_limit_q),
          .cfg_rsv_vc(cfg_rsv_vc_q[p*VCS+:VCS]),
          .cfg_bank_state(cfg_bank_state_q),
          .cfg_tbl_wr_valid(cfg_tbl_wr_valid),
          .cfg_tbl_wr_sel(cfg_tbl_wr_sel),
          .cfg_tbl_wr_bank(cfg_tbl_wr_bank),
          .cfg_tbl_wr_index(cfg_tbl_wr_index),
          .cfg_tbl_wr_data(cfg_tbl_wr_data),
          .cfg_tbl_rd_valid(cfg_tbl_rd_valid),
          .cfg_tbl_rd_sel(cfg_tbl_rd_sel),
          .cfg_tbl_rd_bank(cfg_tbl_rd_bank),
          .cfg_tbl_rd_index(cfg_tbl_rd_index),
          .rte_tbl_rd_valid_q(rte_tbl_rd_valid_q[p]),
          .rte_tbl_rd_data_q(rte_tbl_rd_data_q[p*TBL_DATA_BITS+:TBL_DATA_BITS]),
          .rte_init_done_q(rte_init_done_q[p]),
          .inp_ing_evt_valid_q(inp_ing_evt_valid_q[p]),
          .inp_ing_evt_code_q(inp_ing_evt_code_q[p*EVT_BITS+:EVT_BITS]),
          .inp_rd_evt_valid_q(inp_rd_evt_valid_q[p]),
          .inp_rd_evt_code_q(inp_rd_evt_code_q[p*EVT_BITS+:EVT_BITS]),
          .rte_evt_valid_q(rte_evt_valid_q[p]),
          .rte_evt_code_q(rte_evt_code_q[p*EVT_BITS+:EVT_BITS]),
          .cfg_class_mode(cfg_class_mode_q),
          .cfg_class_bias(cfg_class_bias_q),
          .cfg_hint_age(cfg_hint_age_q),
          .rte_occ_bc_q(rte_occ_bc_q),
          .rte_hint_bc_q(rte_hint_bc_q),
          .inp_hint(inp_hint[p*HINT_VEC_BITS+:HINT_VEC_BITS]),
          .inp_rn_add_valid_q(inp_rn_add_valid_q[p]),
          .inp_rn_add_port_q(inp_rn_add_port_q[p*PORT_BITS+:PORT_BITS]),
          .inp_rn_add_epoch_q(inp_rn_add_epoch_q[p]),
          .inp_rn_sub_valid_q(inp_rn_sub_valid_q[p]),
          .inp_rn_sub_port_q(inp_rn_sub_port_q[p*PORT_BITS+:PORT_BITS]),
          .inp_rn_sub_epoch_q(inp_rn_sub_epoch_q[p]),
          .inp_rn_dis_valid_q(inp_rn_dis_valid_q[p]),
          .inp_rn_dis_port_q(inp_rn_dis_port_q[p*PORT_BITS+:PORT_BITS]),
          .inp_rn_dis_epoch_q(inp_rn_dis_epoch_q[p])
      );

      rvr_outport #(
          .RADIX(RADIX)
      ) u_outport (
          .clk(clk),
          .rst_n(rst_n_unit[RST_OUTPORT+p]),
          .til_col_valid_s8(col_valid),
          .til_col_data_s8(col_data),
          .til_col_head_s8(col_head),
          .til_col_tail_s8(col_tail),
          .til_col_stomp_s8(col_stomp),
          .til_col_ql_s8(col_ql),
          .til_col_pool_s8(col_pool),
          .til_col_inport_s8(col_inport),
          .til_col_invc_s8(col_invc),
          .out_ccrd_valid_q(out_ccrd_valid_q[p*TILE_DIM+:TILE_DIM]),
          .out_ccrd_ql_q(out_ccrd_ql_q[p*TILE_DIM*QL_BITS+:TILE_DIM*QL_BITS]),
          .out_ccrd_pool_q(out_ccrd_pool_q[p*TILE_DIM+:TILE_DIM]),
          .rvr_out_flit_valid(rvr_out_flit_valid[p]),
          .rvr_out_flit_data(rvr_out_flit_data[p*FLIT_BITS+:FLIT_BITS]),
          .rvr_out_flit_vc(rvr_out_flit_vc[p*VC_BITS+:VC_BITS]),
          .rvr_out_flit_head(rvr_out_flit_head[p]),
          .rvr_out_flit_tail(rvr_out_flit_tail[p]),
          .rvr_out_flit_pool(rvr_out_flit_pool[p]),
          .rvr_out_flit_stomp(rvr_out_flit_stomp[p]),
          .rvr_out_crd_valid(rvr_out_crd_valid[p]),
          .rvr_out_crd_vc(rvr_out_crd_vc[p*VC_BITS+:VC_BITS]),
          .rvr_out_crd_pool(rvr_out_crd_pool[p]),
          .rvr_out_crd_count(rvr_out_crd_count[p*CRD_COUNT_BITS+:CRD_COUNT_BITS]),
          .rvr_out_vc_empty(rvr_out_vc_empty[p*VCS+:VCS]),
          .rvr_link_up(rvr_link_up[p]),
          .cfg_vc_map(cfg_vc_map_q[p*MAP_BITS+:MAP_BITS]),
          .cfg_ds_shared(cfg_ds_shared_q[p*CRD_COUNT_BITS+:CRD_COUNT_BITS]),
          .cfg_ds_rsv(cfg_ds_rsv_q[p*VCS+:VCS]),
          .out_crd_excess_q(out_crd_excess_q[p]),
          .rcf_hold(rcf_hold_q[p]),
          .rcf_entry(rcf_entry_q),
          .rcf_fence_set(rcf_fence_set_q[p]),
          .rcf_fence_vc(rcf_fence_vc_q),
          .out_ql_active(out_ql_active[p*QL_BITS*LEVELS+:QL_BITS*LEVELS]),
          .out_rsv_seen_q(out_rsv_seen_q[p*VCS+:VCS]),
          .out_fence_q(out_fence_q[p*LEVELS+:LEVELS]),
          .out_fence_vc_q(out_fence_vc_q[p*LEVELS*VC_BITS+:LEVELS*VC_BITS]),
          .out_idle_q(out_idle_q[p]),
          .out_dep_valid_q(out_dep_valid_q[p]),
          .out_dep_inport_q(out_dep_inport_q[p*PORT_BITS+:PORT_BITS]),
          .out_dep_invc_q(out_dep_invc_q[p*VC_BITS+:VC_BITS]),
          .out_dep_class0_q(out_dep_class0_q[p]),
          .out_hdr_pick_q(out_hdr_pick_q[p]),
          .out_hdr_epoch_q(out_hdr_epoch_q[p]),
          .out_evt_valid_q(out_evt_valid_q[p]),
          .out_evt_code_q(out_evt_code_q[p*EVT_BITS+:EVT_BITS]),
          .out_vc_empty_q(out_vc_empty_q[p*VCS+:VCS]),
          .cfg_own_role(lnk_role_q[p*ROLE_BITS+:ROLE_BITS]),
          .cfg_hint_send(cfg_hint_send_q),
          .cfg_occ_thresh(cfg_occ_thresh_q),
          .rte_slot_hint_q(rte_slot_hint_q),
          .out_occ_q(out_occ_q[p*OCC_VEC_BITS+:OCC_VEC_BITS])
      );
    end
  endgenerate

  // tiles
  generate
    for (t = 0; t < TILES; t = t + 1) begin : g_tile
      localparam integer ROW = t >> TILE_BITS;
      localparam integer COL = t & (TILE_DIM - 1);
      localparam integer FIRST = ROW * TILE_DIM;
      localparam [TILE_BITS-1:0] TILE_ROW = ROW[TILE_BITS-1:0];
      localparam [TILE_BITS-1:0] TILE_COL = COL[TILE_BITS-1:0];

      wire [TILE_DIM-1:0] ccrd_valid;
      wire [TILE_DIM*QL_BITS-1:0] ccrd_ql;
      wire [TILE_DIM-1:0] ccrd_pool;

      // column credits from the outputs of this tile's column, index = output row
      for (k = 0; k < TILE_DIM; k = k + 1) begin : g_ccrd
        localparam integer SRC = (k * TILE_DIM + COL) * TILE_DIM + ROW;

        assign ccrd_valid[k] = out_ccrd_valid_q[SRC];
        assign ccrd_ql[k*QL_BITS+:QL_BITS] = out_ccrd_ql_q[SRC*QL_BITS+:QL_BITS];
        assign ccrd_pool[k] = out_ccrd_pool_q[SRC];
      end

      rvr_tile #(
          .RADIX(RADIX)
      ) u_tile (
          .clk(clk),
          .rst_n(rst_n_unit[RST_TILE+t]),
          .cfg_tile_row(TILE_ROW),
          .cfg_tile_col(TILE_COL),
          .inp_row_valid_s6(inp_row_valid_s6[FIRST+:TILE_DIM]),
          .inp_row_data_s6(inp_row_data_s6[FIRST*FLIT_BITS+:TILE_DIM*FLIT_BITS]),
          .inp_row_col_s6(inp_row_col_s6[FIRST*TILE_BITS+:TILE_DIM*TILE_BITS]),
          .inp_row_orow_s6(inp_row_orow_s6[FIRST*TILE_BITS+:TILE_DIM*TILE_BITS]),
          .inp_row_vc_s6(inp_row_vc_s6[FIRST*VC_BITS+:TILE_DIM*VC_BITS]),
          .inp_row_level_s6(inp_row_level_s6[FIRST*2+:TILE_DIM*2]),
          .inp_row_class_s6(inp_row_class_s6[FIRST*2+:TILE_DIM*2]),
          .inp_row_head_s6(inp_row_head_s6[FIRST+:TILE_DIM]),
          .inp_row_tail_s6(inp_row_tail_s6[FIRST+:TILE_DIM]),
          .inp_row_stomp_s6(inp_row_stomp_s6[FIRST+:TILE_DIM]),
          .inp_row_pool_s6(inp_row_pool_s6[FIRST+:TILE_DIM]),
          .til_rcrd_valid_q(til_rcrd_valid_q[t*TILE_DIM+:TILE_DIM]),
          .til_rcrd_vc_q(til_rcrd_vc_q[t*TILE_DIM*VC_BITS+:TILE_DIM*VC_BITS]),
          .til_rcrd_pool_q(til_rcrd_pool_q[t*TILE_DIM+:TILE_DIM]),
          .til_col_valid_s8(til_col_valid_s8[t*TILE_DIM+:TILE_DIM]),
          .til_col_data_s8(til_col_data_s8[t*TILE_DIM*FLIT_BITS+:TILE_DIM*FLIT_BITS]),
          .til_col_head_s8(til_col_head_s8[t*TILE_DIM+:TILE_DIM]),
          .til_col_tail_s8(til_col_tail_s8[t*TILE_DIM+:TILE_DIM]),
          .til_col_stomp_s8(til_col_stomp_s8[t*TILE_DIM+:TILE_DIM]),
          .til_col_ql_s8(til_col_ql_s8[t*TILE_DIM*QL_BITS+:TILE_DIM*QL_BITS]),
          .til_col_pool_s8(til_col_pool_s8[t*TILE_DIM+:TILE_DIM]),
          .til_col_inport_s8(til_col_inport_s8[t*TILE_DIM*PORT_BITS+:TILE_DIM*PORT_BITS]),
          .til_col_invc_s8(til_col_invc_s8[t*TILE_DIM*VC_BITS+:TILE_DIM*VC_BITS]),
          .out_ccrd_valid_q(ccrd_valid),
          .out_ccrd_ql_q(ccrd_ql),
          .out_ccrd_pool_q(ccrd_pool)
      );
    end
  endgenerate

  // reconfiguration controller
  rvr_reconf #(
      .RADIX(RADIX)
  ) u_reconf (
      .clk(clk),
      .rst_n(rst_n_unit[RST_RECONF]),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .rcf_wr_hit(rcf_wr_hit),
      .rcf_wr_resp(rcf_wr_resp),
      .rcf_rd_hit(rcf_rd_hit),
      .rcf_rd_data(rcf_rd_data),
      .cfg_quiesce_q(cfg_quiesce_q),
      .cfg_vc_map_q(cfg_vc_map_q),
      .out_ql_active(out_ql_active),
      .out_rsv_seen_q(out_rsv_seen_q),
      .out_fence_q(out_fence_q),
      .out_fence_vc_q(out_fence_vc_q),
      .out_idle_q(out_idle_q),
      .cfg_role_start(cfg_role_start),
      .cfg_role_port(cfg_role_port),
      .cfg_role_role(cfg_role_role),
      .cfg_role_refused(cfg_role_refused),
      .cnt_port_busy_q(cnt_port_busy_q),
      .cnt_epoch_busy_q(cnt_epoch_busy_q),
      .rvr_link_up(rvr_link_up),
      .rvr_out_crd_valid(rvr_out_crd_valid),
      .inp_row_valid_s6(inp_row_valid_s6),
      .inp_row_head_s6(inp_row_head_s6),
      .inp_row_epoch_s6(inp_row_epoch_s6),
      .rcf_busy_q(rcf_busy_q),
      .rcf_hold_q(rcf_hold_q),
      .rcf_entry_q(rcf_entry_q),
      .rcf_fence_set_q(rcf_fence_set_q),
      .rcf_fence_vc_q(rcf_fence_vc_q),
      .rcf_map_wr_valid_q(rcf_map_wr_valid_q),
      .rcf_map_wr_port_q(rcf_map_wr_port_q),
      .rcf_map_wr_vc_q(rcf_map_wr_vc_q),
      .rcf_role_busy_q(rcf_role_busy_q),
      .rcf_role_pend_q(rcf_role_pend_q),
      .rcf_role_wr_valid_q(rcf_role_wr_valid_q),
      .rcf_role_wr_port_q(rcf_role_wr_port_q),
      .rcf_role_wr_role_q(rcf_role_wr_role_q),
      .rcf_irq_abort_q(rcf_irq_abort_q),
      .rcf_irq_done_q(rcf_irq_done_q),
      .rcf_irq_role_done_q(rcf_irq_role_done_q),
      .rcf_irq_role_abort_q(rcf_irq_role_abort_q),
      .rcf_irq_peer_q(rcf_irq_peer_q)
  );

  // route counts per output and epoch
  rvr_reconf_count #(
      .RADIX(RADIX)
  ) u_count (
      .clk(clk),
      .rst_n(rst_n_unit[RST_COUNT]),
      .inp_rn_add_valid_q(inp_rn_add_valid_q),
      .inp_rn_add_port_q(inp_rn_add_port_q),
      .inp_rn_add_epoch_q(inp_rn_add_epoch_q),
      .inp_rn_sub_valid_q(inp_rn_sub_valid_q),
      .inp_rn_sub_port_q(inp_rn_sub_port_q),
      .inp_rn_sub_epoch_q(inp_rn_sub_epoch_q),
      .inp_rn_dis_valid_q(inp_rn_dis_valid_q),
      .inp_rn_dis_port_q(inp_rn_dis_port_q),
      .inp_rn_dis_epoch_q(inp_rn_dis_epoch_q),
      .out_hdr_pick_q(out_hdr_pick_q),
      .out_hdr_epoch_q(out_hdr_epoch_q),
      .cnt_port_busy_q(cnt_port_busy_q),
      .cnt_epoch_busy_q(cnt_epoch_busy_q)
  );

  // adaptive selection: occupancy and hint broadcast
  rvr_route_bcast #(
      .RADIX(RADIX)
  ) u_bcast (
      .clk(clk),
      .rst_n(rst_n_unit[RST_BCAST]),
      .out_occ_q(out_occ_q),
      .inp_hint(inp_hint),
      .cfg_port_role(lnk_role_q),
      .cfg_port_slot(cfg_port_slot_q),
      .rte_occ_bc_q(rte_occ_bc_q),
      .rte_hint_bc_q(rte_hint_bc_q),
      .rte_slot_hint_q(rte_slot_hint_q)
  );

  // departure notices back to the inputs
  rvr_depart #(
      .RADIX(RADIX)
  ) u_depart (
      .clk(clk),
      .rst_n(rst_n_unit[RST_DEPART]),
      .out_dep_valid_q(out_dep_valid_q),
      .out_dep_inport_q(out_dep_inport_q),
      .out_dep_invc_q(out_dep_invc_q),
      .out_dep_class0_q(out_dep_class0_q),
      .dep_all_q(dep_all_q),
      .dep_c0_q(dep_c0_q)
  );

endmodule
