`verilator_config

// Blocks of the RADIX 4, 16 and 64 testbench builds. Every port and tile has the same
// parameters and takes its number on tie-off inputs, so each block below is verilated
// and compiled once and shared by all of its instances. The control plane,
// reconfiguration controller and departure network have one instance each and are
// blocks so that they compile in parallel with the rest.
hier_block -module "rvr_inport"
hier_block -module "rvr_outport"
hier_block -module "rvr_tile"
hier_block -module "rvr_depart"
hier_block -module "rvr_ctrl"
hier_block -module "rvr_reconf"
