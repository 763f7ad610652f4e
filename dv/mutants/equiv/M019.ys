# M019 against the RTL: output transmit at radix 16, structural equivalence by induction
# files: rtl/common/rvr_arb.v rtl/outport/rvr_outport_xmit.v
read_slang -I . --top gold_rvr_outport_xmit --top mutant_rvr_outport_xmit -G TILE_DIM=4 -G PORT_BITS=4 gold.v mutant.v
proc
opt_clean
async2sync
equiv_make gold_rvr_outport_xmit mutant_rvr_outport_xmit equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
