# M021 against the RTL: output port at radix 4, from reset, with storage that has no reset starting at zero
# files: rtl/common/rvr_arb.v rtl/common/rvr_pool.v rtl/common/rvr_rf_1r1w.v rtl/outport/rvr_outport.v rtl/outport/rvr_outport_credit.v rtl/outport/rvr_outport_hint.v rtl/outport/rvr_outport_occ.v rtl/outport/rvr_outport_vcalloc.v rtl/outport/rvr_outport_xmit.v
# top: rvr_outport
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
# storage without a reset starts at zero in both copies
setundef -zero -init

[files]
gold.v
mutant.v
miter.sv
rvr_defs.vh
rvr_radix.vh
rvr_regs.vh
rvr_sizes.vh
