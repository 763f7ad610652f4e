# Row-pool head bound at TILE_DIM 2 with two queues, unbounded
[options]
mode prove

[engines]
abc pdr

[script]
read_slang --top fv_tile_alloc_bound rvr_arb.v rvr_tile_alloc.v fv_tile_alloc_bound.sv
prep -top fv_tile_alloc_bound

[files]
rtl/common/rvr_arb.v
rtl/switch/rvr_tile_alloc.v
dv/unit/switch/fv_tile_alloc_bound.sv
