# M043 against the RTL: reconfiguration controller at radix 4, from reset
# files: rtl/reconf/rvr_reconf.v
# top: rvr_reconf
# params: RADIX=4
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . gold.v mutant.v miter.sv --top miter
prep -top miter
memory_map
opt_clean
# storage without a reset starts at zero in both copies, and the x bits of the RTL
# (out-of-range part-selects among them, which appear once the shifts are mapped)
# become zero in both
setundef -zero -init
techmap
opt -fast
setundef -zero

[files]
gold.v
mutant.v
miter.sv
rvr_defs.vh
rvr_radix.vh
rvr_regs.vh
rvr_sizes.vh
