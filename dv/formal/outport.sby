# Output port at radix 4: VC exclusivity and downstream credit conservation, unbounded
[tasks]
alloc
cover

[options]
alloc: mode prove
alloc: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top rvr_fv_outport -G RADIX=4 rvr_arb.v rvr_pool.v rvr_rf_1r1w.v rvr_outport.v rvr_outport_credit.v rvr_outport_fence.v rvr_outport_hint.v rvr_outport_occ.v rvr_outport_vcalloc.v rvr_outport_vcstate.v rvr_outport_xmit.v rvr_fv_outport.sv
prep -top rvr_fv_outport

[files]
rtl/include/rvr_defs.vh
rtl/include/rvr_radix.vh
rtl/common/rvr_arb.v
rtl/common/rvr_pool.v
rtl/common/rvr_rf_1r1w.v
rtl/outport/rvr_outport.v
rtl/outport/rvr_outport_credit.v
rtl/outport/rvr_outport_fence.v
rtl/outport/rvr_outport_hint.v
rtl/outport/rvr_outport_occ.v
rtl/outport/rvr_outport_vcalloc.v
rtl/outport/rvr_outport_vcstate.v
rtl/outport/rvr_outport_xmit.v
dv/formal/rvr_fv_outport.sv
