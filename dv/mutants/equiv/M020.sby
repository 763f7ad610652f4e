# M020 against the RTL: output VC allocator at radix 4 (TILE_DIM 2), from reset, by
# k-induction on the whole state of both copies. The queue field of a VC may differ
# only while the VC is free in its registers, and the merged field that the allocator
# offers only while the VC is not ready. The column arbiter of rvr_outport_xmit grants
# only VCs that rvr_outport_vcalloc shows ready, which the miter assumes, and xmit reads
# the field only of the VC it grants.
# files: rtl/common/rvr_arb.v rtl/outport/rvr_outport_vcalloc.v
# top: rvr_outport_vcalloc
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
