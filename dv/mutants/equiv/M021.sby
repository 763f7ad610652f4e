# M021 against the RTL: output transmitter at the product size (radix 64), from reset,
# by k-induction on the whole state of both copies, with flit data that has no reset
# starting at zero. The header epoch is compared only with the header pick, because
# its one consumer, rvr_reconf_count, reads it only ANDed with out_hdr_pick_q.
# files: rtl/common/rvr_arb.v rtl/outport/rvr_outport_xmit.v
# top: rvr_outport_xmit
# params: TILE_DIM=8,PORT_BITS=6
# expose: state
# qualify: pick_valid_s10 pick_row_s10
# qualify: out_dep_valid_q out_dep_inport_q out_dep_invc_q
# qualify: out_hdr_pick_q out_hdr_epoch_q
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . gold.v mutant.v miter.sv --top miter
prep -top miter
setundef -zero -init
setundef -zero

[files]
gold.v
mutant.v
miter.sv
