# Age classes of the tile column arbiters: the service-order bound, proved by
# k-induction on rvr_arb alone at N = 2, 4 and 8 and on the row allocator at TILE_DIM 2,
# covers of the longest wait it allows at N = 4 and TILE_DIM 2, and a class 1 column
# request at TILE_DIM 4
[tasks]
arb2
arb4
arb8
tile2
arbcover4
cover2
cover4

[options]
arb2: mode prove
arb4: mode prove
arb8: mode prove
tile2: mode prove
arb2: depth 2
arb4: depth 2
arb8: depth 2
tile2: depth 2
arbcover4: mode cover
arbcover4: depth 30
cover2: mode cover
cover2: depth 12
cover4: mode cover
cover4: depth 16

[engines]
smtbmc yices

[script]
arb2: read_slang -G N=2 --top fv_column_age_arb rvr_arb.v fv_column_age_rank.sv fv_column_age_arb.sv
arb4: read_slang -G N=4 --top fv_column_age_arb rvr_arb.v fv_column_age_rank.sv fv_column_age_arb.sv
arb8: read_slang -G N=8 --top fv_column_age_arb rvr_arb.v fv_column_age_rank.sv fv_column_age_arb.sv
arbcover4: read_slang -G N=4 --top fv_column_age_arb rvr_arb.v fv_column_age_rank.sv fv_column_age_arb.sv
tile2: read_slang -G TILE_DIM=2 --top fv_column_age rvr_rf_1r1w.v rvr_pool.v rvr_arb.v rvr_tile_alloc.v rvr_tile_alloc_pool.v rvr_tile_alloc_columns.v fv_column_age_rank.sv fv_column_age.sv
cover2: read_slang -G TILE_DIM=2 --top fv_column_age rvr_rf_1r1w.v rvr_pool.v rvr_arb.v rvr_tile_alloc.v rvr_tile_alloc_pool.v rvr_tile_alloc_columns.v fv_column_age_rank.sv fv_column_age.sv
cover4: read_slang -G TILE_DIM=4 -G COVER_WAIT=4 --top fv_column_age rvr_rf_1r1w.v rvr_pool.v rvr_arb.v rvr_tile_alloc.v rvr_tile_alloc_pool.v rvr_tile_alloc_columns.v fv_column_age_rank.sv fv_column_age.sv
arb2: prep -top fv_column_age_arb
arb4: prep -top fv_column_age_arb
arb8: prep -top fv_column_age_arb
arbcover4: prep -top fv_column_age_arb
tile2: prep -top fv_column_age
cover2: prep -top fv_column_age
cover4: prep -top fv_column_age
tile2: memory_map
cover2: memory_map
cover4: memory_map
opt_clean

[files]
rtl/common/rvr_rf_1r1w.v
rtl/common/rvr_pool.v
rtl/common/rvr_arb.v
rtl/switch/rvr_tile_alloc.v
rtl/switch/rvr_tile_alloc_pool.v
rtl/switch/rvr_tile_alloc_columns.v
dv/unit/switch/fv_column_age_rank.sv
dv/unit/switch/fv_column_age_arb.sv
dv/unit/switch/fv_column_age.sv
