# M014 against the RTL: switch tile at radix 4, from reset, by k-induction on the whole
# state of both copies, with storage that has no reset starting at zero. The launch
# register may differ only while every row pool output register is empty, which holds
# in the first cycle after reset.
# files: rtl/common/rvr_arb.v rtl/common/rvr_pool.v rtl/common/rvr_rf_1r1w.v rtl/switch/rvr_tile_alloc.v rtl/switch/rvr_tile.v
# top: rvr_tile
# params: RADIX=4
# expose: state
# qualify: *u_row_pool.out_valid launch_valid_s7
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -I . gold.v mutant.v miter.sv --top miter
prep -top miter
setundef -zero -init
setundef -zero

[files]
gold.v
mutant.v
miter.sv
