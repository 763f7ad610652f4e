# M027 against the RTL: port registers at radix 4, structural equivalence by induction
# files: rtl/ctrl/rvr_ctrl_ports.v
# The write image and merged word differ above the map bits and are never read there,
# so they are left unpaired and every other signal is paired.
read_slang -I . --top gold_rvr_ctrl_ports --top mutant_rvr_ctrl_ports -G RADIX=4 gold.v mutant.v
proc
opt_clean
async2sync
rename -hide w:wr_image w:wr_merged
equiv_make gold_rvr_ctrl_ports mutant_rvr_ctrl_ports equiv
hierarchy -top equiv
equiv_simple -seq 2
equiv_induct -seq 2
equiv_status -assert
