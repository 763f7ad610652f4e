# Timing of the top level with its units as black boxes, read by OpenSTA from the
# boundary models that the unit runs wrote (syn/timing.tcl)
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
  foreach model $::env(RVR_MODELS_$corner) {
    read_liberty -corner $corner $model
  }
}

read_verilog $::env(RESULTS_DIR)/1_2_yosys.v
link_design $::env(DESIGN_NAME)
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

# Resets are not buffered before placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

# Unit instances stand where the unit runs put their macros. There are no wire
# parasitics here, because OpenSTA alone does not estimate them.
set units 0
set cells 0
foreach inst [get_cells *] {
  incr cells
  if {[string match "rvr_*" [get_property [get_lib_cells -of_objects $inst] name]]} {
    incr units
  }
}
puts "Cell type report:"
puts "  Macro $units"
puts "  Total $cells"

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
report_checks -path_delay max -scenes WC -fields {input_pin}
report_checks -path_delay min -scenes BC
