`verilator_config

// Radix-64 testbench build. These blocks take the same parameters in every port and
// tile, so each is verilated and compiled once and shared by all 64 instances. The
// port and tile modules themselves carry a PORT_ID, ROW or COL and would be built 64
// times over, so they stay in the top-level model.
hier_block -module "rvr_inport_ingress"
hier_block -module "rvr_inport_buf"
hier_block -module "rvr_inport_lists"
hier_block -module "rvr_inport_reroute"
hier_block -module "rvr_inport_credit"
hier_block -module "rvr_route_tables"
hier_block -module "rvr_route_select"
hier_block -module "rvr_outport_vcalloc"
hier_block -module "rvr_outport_xmit"
hier_block -module "rvr_pool"
hier_block -module "rvr_tile_alloc"
hier_block -module "rvr_depart"
