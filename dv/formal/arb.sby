# Allocator exclusivity and starvation bound of rvr_arb, unbounded
[tasks]
n4
n8
cover

[options]
n4: mode prove
n4: depth 4
n8: mode prove
n8: depth 4
cover: mode cover
cover: depth 24

[engines]
smtbmc yices

[script]
n4: read_slang --top rvr_fv_arb -G N=4 rvr_arb.v rvr_fv_arb.sv
n8: read_slang --top rvr_fv_arb -G N=8 rvr_arb.v rvr_fv_arb.sv
cover: read_slang --top rvr_fv_arb -G N=4 rvr_arb.v rvr_fv_arb.sv
prep -top rvr_fv_arb

[files]
rtl/common/rvr_arb.v
dv/formal/rvr_fv_arb.sv
