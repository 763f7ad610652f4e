# Reconfiguration controller at radix 4 with the VC allocator and VC state of one output (TILE_DIM 2)
# on its hold and busy signals: the quiesce bound and the swap, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
read_slang --top rvr_fv_quiesce -G RADIX=4 -G TILE_DIM=2 rvr_arb.v rvr_reconf.v rvr_outport_vcalloc.v rvr_outport_vcstate.v rvr_fv_quiesce.sv
prep -top rvr_fv_quiesce

[files]
rtl/include/rvr_defs.vh
rtl/include/rvr_regs.vh
rtl/common/rvr_arb.v
rtl/reconf/rvr_reconf.v
rtl/outport/rvr_outport_vcalloc.v
rtl/outport/rvr_outport_vcstate.v
dv/formal/rvr_fv_quiesce.sv
