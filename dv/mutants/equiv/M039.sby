# M039 against the RTL: one counter bank at its default size, from reset
# files: rtl/common/rvr_rf_1r1w.v rtl/ctrl/rvr_ctrl_cnt_bank.v
# top: rvr_ctrl_cnt_bank
# params: BANK_PORTS=4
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
