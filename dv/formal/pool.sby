# Flit pool at 4 slots and 2 queues with one marked entry (1-bit data and sideband)
[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24
cover: mode cover
cover: depth 16

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang --top rvr_fv_pool -G DATA_BITS=1 -G SIDE_BITS=1 rvr_rf_1r1w.v rvr_pool.v rvr_fv_pool.sv
prep -top rvr_fv_pool

[files]
rtl/common/rvr_rf_1r1w.v
rtl/common/rvr_pool.v
dv/formal/rvr_fv_pool.sv
