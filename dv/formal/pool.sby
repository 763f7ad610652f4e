# Flit pool at 4 slots, 2 queues, against a FIFO per queue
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
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang --top rvr_fv_pool rvr_rf_1r1w.v rvr_pool.v rvr_fv_pool.sv
prep -top rvr_fv_pool

[files]
rtl/common/rvr_rf_1r1w.v
rtl/common/rvr_pool.v
dv/formal/rvr_fv_pool.sv
