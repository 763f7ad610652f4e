# Flit pool at 4 slots and 2 queues with one marked entry (1-bit data and sideband),
# unbounded
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
read_slang --top rvr_fv_pool -G DATA_BITS=1 -G SIDE_BITS=1 rvr_rf_1r1w.v rvr_pool.v rvr_fv_pool.sv
prep -top rvr_fv_pool
memory_map
opt_clean

[files]
rtl/common/rvr_rf_1r1w.v
rtl/common/rvr_pool.v
dv/formal/rvr_fv_pool.sv
