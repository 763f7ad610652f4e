# Lane turns at TILE_DIM 2 with two queues (k-induction, and covers that the turns
# are used), and the row-pool head count against HEAD_BOUND, unbounded (abc pdr)
[tasks]
turns
cover
bound

[options]
turns: mode prove
turns: depth 8
cover: mode cover
cover: depth 30
bound: mode prove

[engines]
turns: smtbmc yices
cover: smtbmc yices
bound: abc pdr

[script]
turns: read_slang --top fv_tile_alloc_bound rvr_arb.v rvr_tile_alloc.v rvr_tile_alloc_pool.v rvr_tile_alloc_columns.v fv_tile_alloc_bound.sv
cover: read_slang --top fv_tile_alloc_bound rvr_arb.v rvr_tile_alloc.v rvr_tile_alloc_pool.v rvr_tile_alloc_columns.v fv_tile_alloc_bound.sv
bound: read_slang -D HEAD_BOUND_PROOF --top fv_tile_alloc_bound rvr_arb.v rvr_tile_alloc.v rvr_tile_alloc_pool.v rvr_tile_alloc_columns.v fv_tile_alloc_bound.sv
prep -top fv_tile_alloc_bound

[files]
rtl/common/rvr_arb.v
rtl/switch/rvr_tile_alloc.v
rtl/switch/rvr_tile_alloc_pool.v
rtl/switch/rvr_tile_alloc_columns.v
dv/unit/switch/fv_tile_alloc_bound.sv
