# Input port credit return at radix 4 with a 128-flit buffer, unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top rvr_fv_inport_credit -G RADIX=4 -G BUF_FLITS=128 rvr_inport_credit.v rvr_fv_inport_credit.sv
prep -top rvr_fv_inport_credit

[files]
rtl/include/rvr_defs.vh
rtl/include/rvr_radix.vh
rtl/include/rvr_sizes.vh
rtl/inport/rvr_inport_credit.v
dv/formal/rvr_fv_inport_credit.sv
