# Flit pool at 4 slots and 2 queues with one marked entry (1-bit data and sideband),
# unbounded, as the output port uses it (bypass, pop at once) and as the row pools
# use it (no bypass, registered pop for the counts and the free list)
[tasks]
prove
cover
prove_pop
cover_pop

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 16
prove_pop: mode prove
prove_pop: depth 2
cover_pop: mode cover
cover_pop: depth 16

[engines]
smtbmc yices

[script]
prove: read_slang --top rvr_fv_pool -G DATA_BITS=1 -G SIDE_BITS=1 rvr_rf_1r1w.v rvr_pool.v rvr_fv_pool.sv
cover: read_slang --top rvr_fv_pool -G DATA_BITS=1 -G SIDE_BITS=1 rvr_rf_1r1w.v rvr_pool.v rvr_fv_pool.sv
prove_pop: read_slang --top rvr_fv_pool -G DATA_BITS=1 -G SIDE_BITS=1 -G BYPASS=0 -G POP_STAGE=1 rvr_rf_1r1w.v rvr_pool.v rvr_fv_pool.sv
cover_pop: read_slang --top rvr_fv_pool -G DATA_BITS=1 -G SIDE_BITS=1 -G BYPASS=0 -G POP_STAGE=1 rvr_rf_1r1w.v rvr_pool.v rvr_fv_pool.sv
prep -top rvr_fv_pool
memory_map
opt_clean

[files]
rtl/common/rvr_rf_1r1w.v
rtl/common/rvr_pool.v
dv/formal/rvr_fv_pool.sv
