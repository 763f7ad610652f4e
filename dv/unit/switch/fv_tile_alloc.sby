# Tile allocator at radix 4: exclusivity, lanes and column credit conservation, unbounded
[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top fv_tile_alloc rvr_arb.v rvr_tile_alloc.v rvr_tile_alloc_pool.v rvr_tile_alloc_columns.v fv_tile_alloc.sv
prep -top fv_tile_alloc

[files]
rtl/common/rvr_arb.v
rtl/switch/rvr_tile_alloc.v
rtl/switch/rvr_tile_alloc_pool.v
rtl/switch/rvr_tile_alloc_columns.v
dv/unit/switch/fv_tile_alloc.sv
