# M001 against the RTL: input port lists at radix 4 with 128 flits, from reset
# files: rtl/common/rvr_arb.v rtl/inport/rvr_inport_lists.v
# top: rvr_inport_lists
# params: RADIX=4,BUF_FLITS=128
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . gold.v mutant.v miter.sv --top miter
prep -top miter

[files]
gold.v
mutant.v
miter.sv
rvr_defs.vh
rvr_radix.vh
rvr_regs.vh
rvr_sizes.vh
rvr_inport_desc.vh
