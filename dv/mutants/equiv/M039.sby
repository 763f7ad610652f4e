# M039 against the RTL: one counter bank of two ports with three slots, from reset, by k-induction
# on the whole state of both copies
# files: rtl/common/rvr_rf_1r1w.v rtl/ctrl/rvr_ctrl_cnt_bank.v
# top: rvr_ctrl_cnt_bank
# params: BANK_PORTS=2,SLOTS=3,SLOT_BITS=2,PRE_BITS=4,INC_BITS=2
# expose: state
# qualify: cnt_valid_s3 cnt_addr_s3
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -I . gold.v mutant.v miter.sv --top miter
prep -top miter
# counter words without a reset start at zero in both copies
setundef -zero -init
setundef -zero

[files]
gold.v
mutant.v
miter.sv
