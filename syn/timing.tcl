# Cell counts and timing of the synthesized netlist, at the slow and fast corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

# Resets are not buffered before placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

report_cell_usage

foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set paths [find_timing_paths -path_delay $delay -scenes $corner]
    if {[llength $paths] == 0} {
      puts "corner $corner $delay: no constrained path"
      continue
    }
    puts "corner $corner $delay slack [get_property [lindex $paths 0] slack]"
  }
}
report_tns -max
report_tns -min
report_checks -path_delay max -scenes WC -group_path_count 10 -format end
report_checks -path_delay max -scenes WC
report_checks -path_delay min -scenes BC

# Liberty model of the block at each corner, which the top-level run reads in place
# of the block
foreach corner $::env(CORNERS) {
  write_timing_model -scene $corner -library_name $::env(DESIGN_NAME)_$corner \
    -cell_name $::env(DESIGN_NAME) $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
}
