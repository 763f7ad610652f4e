`verilator_config

// Radix-64 testbench build. Every port and tile has the same parameters and takes its
// number on tie-off inputs, so each block below is verilated and compiled once and
// shared by all of its instances. The control plane, reconfiguration controller and
// departure network have one instance each and are blocks so that they compile in
// parallel with the rest.
hier_block -module "rvr_inport"
hier_block -module "rvr_outport"
hier_block -module "rvr_tile"
hier_block -module "rvr_depart"
hier_block -module "rvr_ctrl"
hier_block -module "rvr_reconf"
