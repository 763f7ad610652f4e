# M001 against the RTL: input port lists at radix 4 with 128 flits, from reset, with storage that has no reset starting at zero
# files: rtl/common/rvr_arb.v rtl/inport/rvr_inport_lists.v
# top: rvr_inport_lists
# params: RADIX=4,BUF_FLITS=128
# qualify: lst_out_valid_s5 lst_out_fill_s5 lst_out_head_s5 lst_out_tail_s5 lst_out_stomp_s5 lst_out_col_s5 lst_out_orow_s5 lst_out_vc_s5 lst_out_level_s5 lst_out_class_s5 lst_out_pool_s5 lst_out_rw_s5
# qualify: lst_free_valid lst_free_slot
# qualify: lst_ret_valid_q lst_ret_pool_q lst_ret_vc_q
# qualify: lst_drop_valid_q lst_drop_vc_q
# qualify: lst_rd_valid lst_rd_slot
[options]
mode prove
depth 12

[engines]
smtbmc

[script]
read_slang -I . gold.v mutant.v miter.sv --top miter
prep -top miter
memory_map
opt_clean
# storage without a reset starts at zero in both copies
setundef -zero -undriven -init

[files]
gold.v
mutant.v
miter.sv
rvr_defs.vh
rvr_radix.vh
rvr_regs.vh
rvr_sizes.vh
rvr_inport_desc.vh
