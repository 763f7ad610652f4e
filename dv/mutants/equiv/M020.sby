# M020 against the RTL: output VC state at radix 4 (TILE_DIM 2), from reset, by
# k-induction on the whole state of both copies, with the allocator's winner register
# and map copies as free inputs. The queue field of a VC may differ only while the VC
# is free in its registers, and the merged field that the VC state offers only while
# the VC is not ready. The column arbiter of rvr_outport_xmit grants only VCs that
# rvr_outport_vcstate shows ready, which the miter assumes, and xmit reads the field
# only of the VC it grants.
# files: rtl/outport/rvr_outport_vcstate.v
# top: rvr_outport_vcstate
# params: TILE_DIM=2
# expose: state
# qualify-each: 12 out_vc_busy_q[{i}] out_vc_ql_q[{i}*4+:4]
# qualify-each: 12 out_vc_ready[{i}] out_vc_ql[{i}*4+:4]
# assume: ({out_pick_gnt} & ~{out_vc_ready}) == 0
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
