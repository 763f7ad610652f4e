# Output port VC allocation, column arbitration and transmit at radix 4 with the
# column pools replaced by their contract: whole packets on every link VC, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top rvr_fv_outport_link -G TILE_DIM=2 rvr_arb.v rvr_outport_credit.v rvr_outport_vcalloc.v rvr_outport_vcstate.v rvr_outport_xmit.v rvr_fv_outport_link.sv
prep -top rvr_fv_outport_link

[files]
rtl/include/rvr_defs.vh
rtl/common/rvr_arb.v
rtl/outport/rvr_outport_credit.v
rtl/outport/rvr_outport_vcalloc.v
rtl/outport/rvr_outport_vcstate.v
rtl/outport/rvr_outport_xmit.v
dv/formal/rvr_fv_outport_link.sv
