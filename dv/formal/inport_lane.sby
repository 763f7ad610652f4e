# Row lane gate of the input port's list scheduler at radix 4 with a 16-flit buffer:
# one open packet per input VC and tile column on the row bus, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 12

[engines]
smtbmc yices

[script]
read_slang --top rvr_fv_inport_lane -G RADIX=4 -G BUF_FLITS=16 rvr_arb.v rvr_inport_list.v rvr_inport_fence.v rvr_inport_lists.v rvr_fv_inport_lane.sv
prep -top rvr_fv_inport_lane

[files]
rtl/include/rvr_defs.vh
rtl/include/rvr_radix.vh
rtl/include/rvr_sizes.vh
rtl/inport/rvr_inport_desc.vh
rtl/common/rvr_arb.v
rtl/inport/rvr_inport_list.v
rtl/inport/rvr_inport_fence.v
rtl/inport/rvr_inport_lists.v
dv/formal/rvr_fv_inport_lane.sv
