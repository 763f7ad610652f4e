// Control plane: AXI4-Lite slave, register file, bank and table commands, link
// state, event totals, per-port counters and interrupts. The AXI front end presents one write and one
// read per cycle on an internal register bus, and each part decodes its own
// addresses. An address that no part claims answers DECERR. The bus also leaves the
// block for the reconfiguration controller, whose answers are merged here.
module rvr_ctrl #(
    parameter integer RADIX = 64,
    parameter integer BUF_FLITS = 512
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite slave
    input wire rvr_axi_awvalid,
    output wire rvr_axi_awready,
    input wire [15:0] rvr_axi_awaddr,
    input wire [2:0] rvr_axi_awprot,
    input wire rvr_axi_wvalid,
    output wire rvr_axi_wready,
    input wire [31:0] rvr_axi_wdata,
    input wire [3:0] rvr_axi_wstrb,
    output wire rvr_axi_bvalid,
    input wire rvr_axi_bready,
    output wire [1:0] rvr_axi_bresp,
    input wire rvr_axi_arvalid,
    output wire rvr_axi_arready,
    input wire [15:0] rvr_axi_araddr,
    input wire [2:0] rvr_axi_arprot,
    output wire rvr_axi_rvalid,
    input wire rvr_axi_rready,
    output wire [31:0] rvr_axi_rdata,
    output wire [1:0] rvr_axi_rresp,

    // interrupts
    output wire rvr_irq_error,
    output wire rvr_irq_link,
    output wire rvr_irq_reconfig,

    // link state
    input  wire [RADIX-1:0] rvr_link_up,
    output wire [RADIX-1:0] cfg_link_en_q,

    // configuration
    output wire [9:0] cfg_own_group_q,
    output wire [4:0] cfg_own_router_q,
    output wire [RADIX*2-1:0] lnk_role_q,
    output wire [3:0] cfg_hop_limit_q,
    output wire [7:0] cfg_class_mode_q,
    output wire [31:0] cfg_class_bias_q,
    output wire [11:0] cfg_hint_age_q,
    output wire cfg_hint_send_q,
    output wire [29:0] cfg_occ_thresh_q,
    output wire [RADIX*4-1:0] cfg_port_slot_q,
    output wire [RADIX*12-1:0] cfg_rsv_vc_q,
    output wire [RADIX*48-1:0] cfg_vc_map_q,
    output wire [3:0] cfg_bank_state_q,
    output wire [RADIX-1:0] lnk_usable_q,
    output wire [RADIX-1:0] lnk_live_q,
    output wire [RADIX-1:0] lnk_off_q,
    output wire [7:0] lnk_version_q,
    output wire [8:0] cfg_quiesce_q,
    output wire [RADIX*10-1:0] cfg_ds_shared_q,
    output wire [RADIX*12-1:0] cfg_ds_rsv_q,

    // register bus to the reconfiguration controller, and its answers
    output wire cfg_bus_wr_valid,
    output wire [15:2] cfg_bus_wr_addr,
    output wire [31:0] cfg_bus_wr_data,
    output wire [3:0] cfg_bus_wr_strb,
    output wire [15:2] cfg_bus_rd_addr,
    input wire rcf_wr_hit,
    input wire [1:0] rcf_wr_resp,
    input wire rcf_rd_hit,
    input wire [31:0] rcf_rd_data,

    // remap swap and reconfiguration events
    input wire rcf_busy_q,
    input wire rcf_map_wr_valid_q,
    input wire [$clog2(RADIX)-1:0] rcf_map_wr_port_q,
    input wire [3:0] rcf_map_wr_entry_q,
    input wire [3:0] rcf_map_wr_vc_q,
    input wire rcf_irq_abort_q,
    input wire rcf_irq_done_q,
    input wire rcf_role_busy_q,
    input wire [RADIX-1:0] rcf_role_pend_q,
    input wire rcf_role_wr_valid_q,
    input wire [$clog2(RADIX)-1:0] rcf_role_wr_port_q,
    input wire [1:0] rcf_role_wr_role_q,
    output wire cfg_role_start,
    output wire [$clog2(RADIX)-1:0] cfg_role_port,
    output wire [1:0] cfg_role_role,
    output wire cfg_role_refused,
    input wire rcf_irq_role_done_q,
    input wire rcf_irq_role_abort_q,
    input wire rcf_irq_peer_q,

    // table broadcast and read-back
    output wire cfg_tbl_wr_valid,
    output wire [1:0] cfg_tbl_wr_sel,
    output wire cfg_tbl_wr_bank,
    output wire [9:0] cfg_tbl_wr_index,
    output wire [43:0] cfg_tbl_wr_data,
    output wire cfg_tbl_rd_valid,
    output wire [1:0] cfg_tbl_rd_sel,
    output wire cfg_tbl_rd_bank,
    output wire [9:0] cfg_tbl_rd_index,
    input wire rte_tbl_rd_valid_q,
    input wire [43:0] rte_tbl_rd_data_q,
    input wire rte_init_done_q,

    // events and status of every port
    input wire [RADIX-1:0] inp_ing_evt_valid_q,
    input wire [RADIX*4-1:0] inp_ing_evt_code_q,
    input wire [RADIX-1:0] inp_rd_evt_valid_q,
    input wire [RADIX*4-1:0] inp_rd_evt_code_q,
    input wire [RADIX-1:0] rte_evt_valid_q,
    input wire [RADIX*4-1:0] rte_evt_code_q,
    input wire [RADIX-1:0] out_evt_valid_q,
    input wire [RADIX*4-1:0] out_evt_code_q,
    input wire [RADIX*12-1:0] out_vc_empty_q,

    // statistics and credit excess of every port
    input wire [RADIX-1:0] rvr_in_flit_valid,
    input wire [RADIX-1:0] rvr_in_flit_head,
    input wire [RADIX-1:0] rvr_out_flit_valid,
    input wire [RADIX-1:0] rvr_out_flit_head,
    input wire [RADIX-1:0] out_crd_excess_q,

    // remap fences of every port
    input wire [RADIX*3-1:0] out_fence_q
);

  `include "rvr_regs.vh"

  // The protection bits carry no meaning for this slave.
  wire unused_prot = ^{rvr_axi_awprot, rvr_axi_arprot};

  // class 0 is always deterministic
  assign cfg_class_mode_q[1:0] = 2'b00;

  wire cfg_bus_wr_done;
  wire [1:0] cfg_bus_wr_resp;
  wire cfg_bus_rd_valid;
  wire [31:0] cfg_bus_rd_data;
  wire [1:0] cfg_bus_rd_resp;
  wire cfg_bus_rd_done;

  wire cfg_glb_wr_hit;
  wire [1:0] cfg_glb_wr_resp;
  wire cfg_glb_rd_hit;
  wire [31:0] cfg_glb_rd_data;
  wire cfg_port_wr_hit;
  wire [1:0] cfg_port_wr_resp;
  wire cfg_port_rd_hit;
  wire [31:0] cfg_port_rd_data;
  wire cfg_tab_wr_hit;
  wire cfg_tab_wr_done;
  wire [1:0] cfg_tab_wr_resp;
  wire cfg_tab_rd_hit;
  wire [31:0] cfg_tab_rd_data;
  wire sta_wr_hit;
  wire [1:0] sta_wr_resp;
  wire sta_rd_hit;
  wire [31:0] sta_rd_data;
  wire cnt_rd_hit;
  wire cnt_rd_done;
  wire [31:0] cnt_rd_data;
  wire sta_clear_ports;
  wire sta_clear_one;
  wire [5:0] sta_clear_port;
  wire [RADIX-1:0] lnk_change_ports;

  wire [RADIX*2-1:0] cfg_port_role_q;
  wire [RADIX-1:0] cfg_port_enable_q;
  wire [RADIX-1:0] cfg_port_link_en_q;
  wire [RADIX-1:0] lnk_link_up;
  wire [RADIX-1:0] lnk_link_up_q;
  wire cfg_bank_commit;
  wire lnk_change;

  // AXI front end
  rvr_ctrl_axil u_axil (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_axi_awvalid(rvr_axi_awvalid),
      .rvr_axi_awready(rvr_axi_awready),
      .rvr_axi_awaddr(rvr_axi_awaddr),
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
      .rvr_axi_rvalid(rvr_axi_rvalid),
      .rvr_axi_rready(rvr_axi_rready),
      .rvr_axi_rdata(rvr_axi_rdata),
      .rvr_axi_rresp(rvr_axi_rresp),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_wr_done(cfg_bus_wr_done),
      .cfg_bus_wr_resp(cfg_bus_wr_resp),
      .cfg_bus_rd_valid(cfg_bus_rd_valid),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .cfg_bus_rd_done(cfg_bus_rd_done),
      .cfg_bus_rd_data(cfg_bus_rd_data),
      .cfg_bus_rd_resp(cfg_bus_rd_resp)
  );

  // response merge; every part drives zero when it is not addressed
  wire wr_hit = cfg_glb_wr_hit | cfg_port_wr_hit | cfg_tab_wr_hit | sta_wr_hit | rcf_wr_hit;
  wire rd_hit = cfg_glb_rd_hit | cfg_port_rd_hit | cfg_tab_rd_hit | sta_rd_hit | cnt_rd_hit |
      rcf_rd_hit;
  wire [1:0] wr_part_resp = ({2{cfg_glb_wr_hit}} & cfg_glb_wr_resp) |
      ({2{cfg_port_wr_hit}} & cfg_port_wr_resp) | ({2{cfg_tab_wr_hit}} & cfg_tab_wr_resp) |
      ({2{sta_wr_hit}} & sta_wr_resp) | ({2{rcf_wr_hit}} & rcf_wr_resp);

  assign cfg_bus_wr_done = !cfg_tab_wr_hit || cfg_tab_wr_done;
  assign cfg_bus_wr_resp = wr_hit ? wr_part_resp : AXI_RESP_DECERR;
  assign cfg_bus_rd_done = !cnt_rd_hit || cnt_rd_done;
  assign cfg_bus_rd_data = cfg_glb_rd_data | cfg_port_rd_data | cfg_tab_rd_data | sta_rd_data |
      cnt_rd_data | rcf_rd_data;
  assign cfg_bus_rd_resp = rd_hit ? AXI_RESP_OKAY : AXI_RESP_DECERR;

  // global registers and interrupts
  rvr_ctrl_regs #(
      .RADIX(RADIX),
      .BUF_FLITS(BUF_FLITS)
  ) u_regs (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .cfg_glb_wr_hit(cfg_glb_wr_hit),
      .cfg_glb_wr_resp(cfg_glb_wr_resp),
      .cfg_glb_rd_hit(cfg_glb_rd_hit),
      .cfg_glb_rd_data(cfg_glb_rd_data),
      .inp_ing_evt_valid_q(inp_ing_evt_valid_q),
      .inp_ing_evt_code_q(inp_ing_evt_code_q),
      .lnk_change(lnk_change),
      .lnk_change_ports(lnk_change_ports),
      .out_crd_excess_q(out_crd_excess_q),
      .cfg_bank_commit(cfg_bank_commit),
      .lnk_version_q(lnk_version_q),
      .rcf_irq_abort(rcf_irq_abort_q),
      .rcf_irq_done(rcf_irq_done_q),
      .rcf_irq_role_done(rcf_irq_role_done_q),
      .rcf_irq_role_abort(rcf_irq_role_abort_q),
      .rcf_irq_peer(rcf_irq_peer_q),
      .cfg_own_group_q(cfg_own_group_q),
      .cfg_own_router_q(cfg_own_router_q),
      .cfg_hop_limit_q(cfg_hop_limit_q),
      .cfg_quiesce_q(cfg_quiesce_q),
      .cfg_class_mode_q(cfg_class_mode_q[7:2]),
      .cfg_class_bias_q(cfg_class_bias_q),
      .cfg_hint_age_q(cfg_hint_age_q),
      .cfg_hint_send_q(cfg_hint_send_q),
      .cfg_occ_thresh_q(cfg_occ_thresh_q),
      .rvr_irq_error(rvr_irq_error),
      .rvr_irq_link(rvr_irq_link),
      .rvr_irq_reconfig(rvr_irq_reconfig)
  );

  // per-port registers
  rvr_ctrl_ports #(
      .RADIX(RADIX)
  ) u_ports (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .cfg_port_wr_hit(cfg_port_wr_hit),
      .cfg_port_wr_resp(cfg_port_wr_resp),
      .cfg_port_rd_hit(cfg_port_rd_hit),
      .cfg_port_rd_data(cfg_port_rd_data),
      .lnk_link_up_q(lnk_link_up_q),
      .lnk_usable_q(lnk_usable_q),
      .cfg_link_en_q(cfg_link_en_q),
      .out_vc_empty_q(out_vc_empty_q),
      .out_fence_q(out_fence_q),
      .rcf_busy_q(rcf_busy_q),
      .rcf_map_wr_valid_q(rcf_map_wr_valid_q),
      .rcf_map_wr_port_q(rcf_map_wr_port_q),
      .rcf_map_wr_entry_q(rcf_map_wr_entry_q),
      .rcf_map_wr_vc_q(rcf_map_wr_vc_q),
      .rcf_role_busy_q(rcf_role_busy_q),
      .rcf_role_pend_q(rcf_role_pend_q),
      .rcf_role_wr_valid_q(rcf_role_wr_valid_q),
      .rcf_role_wr_port_q(rcf_role_wr_port_q),
      .rcf_role_wr_role_q(rcf_role_wr_role_q),
      .cfg_role_start(cfg_role_start),
      .cfg_role_port(cfg_role_port),
      .cfg_role_role(cfg_role_role),
      .cfg_role_refused(cfg_role_refused),
      .cfg_port_role_q(cfg_port_role_q),
      .cfg_port_enable_q(cfg_port_enable_q),
      .cfg_port_link_en_q(cfg_port_link_en_q),
      .cfg_rsv_vc_q(cfg_rsv_vc_q),
      .cfg_vc_map_q(cfg_vc_map_q),
      .cfg_ds_shared_q(cfg_ds_shared_q),
      .cfg_ds_rsv_q(cfg_ds_rsv_q),
      .cfg_port_slot_q(cfg_port_slot_q)
  );

  // banks and table commands
  rvr_ctrl_tables u_tables (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .cfg_tab_wr_hit(cfg_tab_wr_hit),
      .cfg_tab_wr_done(cfg_tab_wr_done),
      .cfg_tab_wr_resp(cfg_tab_wr_resp),
      .cfg_tab_rd_hit(cfg_tab_rd_hit),
      .cfg_tab_rd_data(cfg_tab_rd_data),
      .cfg_bank_state_q(cfg_bank_state_q),
      .cfg_bank_commit(cfg_bank_commit),
      .cfg_tbl_wr_valid(cfg_tbl_wr_valid),
      .cfg_tbl_wr_sel(cfg_tbl_wr_sel),
      .cfg_tbl_wr_bank(cfg_tbl_wr_bank),
      .cfg_tbl_wr_index(cfg_tbl_wr_index),
      .cfg_tbl_wr_data(cfg_tbl_wr_data),
      .cfg_tbl_rd_valid(cfg_tbl_rd_valid),
      .cfg_tbl_rd_sel(cfg_tbl_rd_sel),
      .cfg_tbl_rd_bank(cfg_tbl_rd_bank),
      .cfg_tbl_rd_index(cfg_tbl_rd_index),
      .rte_tbl_rd_valid_q(rte_tbl_rd_valid_q),
      .rte_tbl_rd_data_q(rte_tbl_rd_data_q),
      .rte_init_done_q(rte_init_done_q)
  );

  // link state
  rvr_ctrl_link #(
      .RADIX(RADIX)
  ) u_link (
      .clk(clk),
      .rst_n(rst_n),
      .rvr_link_up(rvr_link_up),
      .cfg_port_role_q(cfg_port_role_q),
      .cfg_port_enable_q(cfg_port_enable_q),
      .cfg_port_link_en_q(cfg_port_link_en_q),
      .rte_init_done_q(rte_init_done_q),
      .cfg_bank_commit(cfg_bank_commit),
      .rcf_role_pend_q(rcf_role_pend_q),
      .cfg_link_en_q(cfg_link_en_q),
      .lnk_link_up(lnk_link_up),
      .lnk_link_up_q(lnk_link_up_q),
      .lnk_usable_q(lnk_usable_q),
      .lnk_live_q(lnk_live_q),
      .lnk_off_q(lnk_off_q),
      .lnk_role_q(lnk_role_q),
      .lnk_version_q(lnk_version_q),
      .lnk_change(lnk_change),
      .lnk_change_ports(lnk_change_ports)
  );

  // event totals
  rvr_ctrl_stats #(
      .RADIX(RADIX)
  ) u_stats (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_wr_valid(cfg_bus_wr_valid),
      .cfg_bus_wr_addr(cfg_bus_wr_addr),
      .cfg_bus_wr_data(cfg_bus_wr_data),
      .cfg_bus_wr_strb(cfg_bus_wr_strb),
      .cfg_bus_rd_valid(cfg_bus_rd_valid),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .sta_wr_hit(sta_wr_hit),
      .sta_wr_resp(sta_wr_resp),
      .sta_rd_hit(sta_rd_hit),
      .sta_rd_data(sta_rd_data),
      .sta_clear_ports(sta_clear_ports),
      .sta_clear_one(sta_clear_one),
      .sta_clear_port(sta_clear_port),
      .inp_ing_evt_valid_q(inp_ing_evt_valid_q),
      .inp_ing_evt_code_q(inp_ing_evt_code_q),
      .inp_rd_evt_valid_q(inp_rd_evt_valid_q),
      .inp_rd_evt_code_q(inp_rd_evt_code_q),
      .rte_evt_valid_q(rte_evt_valid_q),
      .rte_evt_code_q(rte_evt_code_q),
      .out_evt_valid_q(out_evt_valid_q),
      .out_evt_code_q(out_evt_code_q),
      .out_crd_excess_q(out_crd_excess_q)
  );

  // per-port counters
  rvr_ctrl_counters #(
      .RADIX(RADIX)
  ) u_counters (
      .clk(clk),
      .rst_n(rst_n),
      .cfg_bus_rd_valid(cfg_bus_rd_valid),
      .cfg_bus_rd_addr(cfg_bus_rd_addr),
      .cnt_rd_hit(cnt_rd_hit),
      .cnt_rd_done(cnt_rd_done),
      .cnt_rd_data(cnt_rd_data),
      .sta_clear_ports(sta_clear_ports),
      .sta_clear_one(sta_clear_one),
      .sta_clear_port(sta_clear_port),
      .inp_ing_evt_valid_q(inp_ing_evt_valid_q),
      .inp_ing_evt_code_q(inp_ing_evt_code_q),
      .inp_rd_evt_valid_q(inp_rd_evt_valid_q),
      .inp_rd_evt_code_q(inp_rd_evt_code_q),
      .rte_evt_valid_q(rte_evt_valid_q),
      .rte_evt_code_q(rte_evt_code_q),
      .out_evt_valid_q(out_evt_valid_q),
      .out_evt_code_q(out_evt_code_q),
      .out_crd_excess_q(out_crd_excess_q),
      .lnk_link_up(lnk_link_up),
      .rvr_in_flit_valid(rvr_in_flit_valid),
      .rvr_in_flit_head(rvr_in_flit_head),
      .rvr_out_flit_valid(rvr_out_flit_valid),
      .rvr_out_flit_head(rvr_out_flit_head)
  );

endmodule
