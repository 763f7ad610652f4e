# M039 against the RTL: one counter bank at its shipped size, structural equivalence
# files: rtl/ctrl/rvr_ctrl_cnt_bank.v
# cnt_addr_s3 differs only in its reset value and is read only under cnt_valid_s3, so it
# is left unpaired and every other signal, the pre-counters among them, is paired. The
# counter RAM is one black box that both copies share once its inputs are paired, so
# the proof holds for any RAM contents. equiv_induct has no model of the black box,
# and equiv_simple proves every pair alone.
read_slang -I . --blackboxed-module rvr_rf_1r1w --top gold_rvr_ctrl_cnt_bank --top mutant_rvr_ctrl_cnt_bank -G BANK_PORTS=4 -G SLOTS=19 -G SLOT_BITS=5 -G PRE_BITS=9 -G INC_BITS=3 gold.v mutant.v gold/rtl/common/rvr_rf_1r1w.v
proc
opt_clean
async2sync
rename -hide w:cnt_addr_s3
equiv_make gold_rvr_ctrl_cnt_bank mutant_rvr_ctrl_cnt_bank equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_status -assert
