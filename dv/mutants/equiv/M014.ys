# M014 against the RTL: one switch tile at radix 4, structural equivalence
# files: rtl/common/rvr_pool.v rtl/switch/rvr_tile.v
# launch_valid_s7 differs only in its reset value and is left unpaired. The row
# allocator and the pool storage, which the fault does not touch, are black boxes
# that both copies share once their inputs are paired, so the proof holds for any
# allocator decision and any storage contents. equiv_induct has no model of a black
# box, and equiv_simple proves every pair alone.
read_slang -I . --no-implicit-memories --blackboxed-module rvr_rf_1r1w --blackboxed-module rvr_tile_alloc --top gold_rvr_tile --top mutant_rvr_tile -G RADIX=4 gold.v mutant.v gold/rtl/common/rvr_rf_1r1w.v gold/rtl/common/rvr_arb.v gold/rtl/switch/rvr_tile_alloc.v gold/rtl/switch/rvr_tile_alloc_pool.v gold/rtl/switch/rvr_tile_alloc_columns.v
proc
opt_clean
async2sync
rename -hide w:launch_valid_s7
equiv_make gold_rvr_tile mutant_rvr_tile equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_status -assert
