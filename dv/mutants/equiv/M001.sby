# M001 against the RTL: input port lists at radix 4 with 128 flits, from reset, with storage that has no reset starting at zero
# files: rtl/common/rvr_arb.v rtl/inport/rvr_inport_lists.v
# top: rvr_inport_lists
# params: RADIX=4,BUF_FLITS=128
[options]
mode prove
depth 12

[engines]
smtbmc

[script]
read_slang -I . gold.v mutant.v miter.sv --top miter
prep -top miter
memory_map
opt_clean
# storage without a reset starts at zero in both copies
setundef -zero -undriven -init

[files]
gold.v
mutant.v
miter.sv
rvr_defs.vh
rvr_radix.vh
rvr_regs.vh
rvr_sizes.vh
rvr_inport_desc.vh
