# Bounded cover of the column arbiter's oldest age class at radix 4, outside CI.
# The pool arbiter's cover is reached. Both column covers are not within the depth.
[options]
mode cover
depth 64

[engines]
smtbmc yices

[script]
read_slang --top fv_column_age rvr_arb.v rvr_tile_alloc.v fv_tile_alloc.sv fv_column_age.sv
prep -top fv_column_age

[files]
rtl/common/rvr_arb.v
rtl/switch/rvr_tile_alloc.v
dv/unit/switch/fv_tile_alloc.sv
dv/unit/switch/fv_column_age.sv
