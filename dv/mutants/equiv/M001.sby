# M001 against the RTL: input port lists at radix 4 with 128 flits, from reset, by
# k-induction on the whole state of both copies, with storage that has no reset
# starting at zero. The start flag, and the read state that the writer's wake-ups
# change through it, may differ only while the list is empty, and the lookup address
# matters only in a cycle with a grant, because the buffer answers it from flops. The
# output fields are compared while their valid is set.
# files: rtl/common/rvr_arb.v rtl/inport/rvr_inport_list.v rtl/inport/rvr_inport_fence.v rtl/inport/rvr_inport_lists.v
# top: rvr_inport_lists
# params: RADIX=4,BUF_FLITS=128
# expose: state
# expose-wire: gnt_any
# qualify: lst_out_valid_s5 lst_out_fill_s5 lst_out_head_s5 lst_out_tail_s5 lst_out_stomp_s5 lst_out_col_s5 lst_out_orow_s5 lst_out_vc_s5 lst_out_level_s5 lst_out_class_s5 lst_out_pool_s5 lst_out_rw_s5
# qualify: lst_free_valid lst_free_slot
# qualify: lst_ret_valid_q lst_ret_pool_q lst_ret_vc_q
# qualify: lst_drop_valid_q lst_drop_vc_q
# qualify: lst_rd_valid lst_rd_slot
# qualify: gnt_any lst_lk_slot
# qualify-each: 36 g_list[{i}].u_list.lst_count_q g_list[{i}].u_list.rd_started_q
# qualify-each: 36 g_list[{i}].u_list.lst_count_q g_list[{i}].u_list.rd_ok_q
# qualify-each: 36 g_list[{i}].u_list.lst_count_q g_list[{i}].u_list.rd_fill_q
# qualify-each: 36 g_list[{i}].u_list.lst_count_q g_list[{i}].u_list.rd_slot_q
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
