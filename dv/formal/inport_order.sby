# Class 0 segment tags of the input port's ordering unit at radix 4, unbounded: for
# every VC a new tag exactly when the segment rule asks for one, and over free abstract
# tables one entry for each destination within a segment. The whole-turn cover needs
# 259 steps and runs outside CI. The covers use yices, which reaches them in half the
# time of bitwuzla. The proof keeps bitwuzla, because its induction step ran for 30
# minutes under yices without a result.
[tasks]
prove
cover
cover_turn

[options]
prove: mode prove
prove: depth 2
cover: mode cover
cover: depth 8
cover_turn: mode cover
cover_turn: depth 262
cover_turn: skip 256

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
cover_turn: smtbmc bitwuzla

[script]
~cover_turn: read_slang --top rvr_fv_inport_order -G RADIX=4 rvr_inport_order_vc.v rvr_inport_order.v rvr_fv_inport_order.sv
cover_turn: read_slang --top rvr_fv_inport_order -G RADIX=4 -G TURN_COVER=1 rvr_inport_order_vc.v rvr_inport_order.v rvr_fv_inport_order.sv
prep -top rvr_fv_inport_order

[files]
rtl/include/rvr_defs.vh
rtl/include/rvr_radix.vh
rtl/inport/rvr_inport_desc.vh
rtl/inport/rvr_inport_order_vc.v
rtl/inport/rvr_inport_order.v
dv/formal/rvr_fv_inport_order.sv
