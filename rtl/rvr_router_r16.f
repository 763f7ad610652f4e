-Irtl/include
-Irtl/inport
rtl/common/rvr_arb.v
rtl/common/rvr_pool.v
rtl/common/rvr_reset_sync.v
rtl/common/rvr_rf_1r1w.v
rtl/common/rvr_sram_sp.v
rtl/ctrl/rvr_ctrl.v
rtl/ctrl/rvr_ctrl_axil.v
rtl/ctrl/rvr_ctrl_cnt_bank.v
rtl/ctrl/rvr_ctrl_counters.v
rtl/ctrl/rvr_ctrl_link.v
rtl/ctrl/rvr_ctrl_ports.v
rtl/ctrl/rvr_ctrl_regs.v
rtl/ctrl/rvr_ctrl_skid.v
rtl/ctrl/rvr_ctrl_stats.v
rtl/ctrl/rvr_ctrl_tables.v
rtl/inport/rvr_inport.v
rtl/inport/rvr_inport_buf.v
rtl/inport/rvr_inport_crc.v
rtl/inport/rvr_inport_credit.v
rtl/inport/rvr_inport_evtq.v
rtl/inport/rvr_inport_fence.v
rtl/inport/rvr_inport_hint.v
rtl/inport/rvr_inport_ingress.v
rtl/inport/rvr_inport_list.v
rtl/inport/rvr_inport_lists.v
rtl/inport/rvr_inport_order_vc.v
rtl/inport/rvr_inport_order.v
rtl/inport/rvr_inport_reroute.v
rtl/inport/rvr_inport_session.v
rtl/outport/rvr_outport.v
rtl/outport/rvr_outport_credit.v
rtl/outport/rvr_outport_fence.v
rtl/outport/rvr_outport_hint.v
rtl/outport/rvr_outport_occ.v
rtl/outport/rvr_outport_vcalloc.v
rtl/outport/rvr_outport_vcstate.v
rtl/outport/rvr_outport_xmit.v
rtl/reconf/rvr_reconf.v
rtl/reconf/rvr_reconf_count.v
rtl/route/rvr_route.v
rtl/route/rvr_route_adapt.v
rtl/route/rvr_route_bcast.v
rtl/route/rvr_route_least.v
rtl/route/rvr_route_tables.v
rtl/route/rvr_route_valiant.v
rtl/switch/rvr_depart.v
rtl/switch/rvr_depart_port.v
rtl/switch/rvr_tile.v
rtl/switch/rvr_tile_alloc.v
rtl/switch/rvr_tile_alloc_columns.v
rtl/switch/rvr_tile_alloc_pool.v
rtl/top/rvr_router.v
