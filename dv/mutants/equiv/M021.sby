# M021 against the RTL: output transmitter at the product size (radix 64), from reset, with flit data that has no reset starting at zero
# files: rtl/common/rvr_arb.v rtl/outport/rvr_outport_xmit.v
# top: rvr_outport_xmit
# params: TILE_DIM=8,PORT_BITS=6
# qualify: out_dep_valid_q out_dep_inport_q out_dep_invc_q out_dep_class0_q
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
