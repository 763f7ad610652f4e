# Timing of the top level with its units as black boxes, read by OpenSTA from the
# boundary models that the unit runs wrote (syn/timing.tcl)
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# Every black-box unit needs its model at every corner, and each model holds one cell
# named after its unit.
set units $::env(RVR_UNITS)
foreach corner $::env(CORNERS) {
  set models $::env(RVR_MODELS_$corner)
  if {[llength $models] != [llength $units]} {
    error "top timing: [llength $units] units but [llength $models] $corner models"
  }
  foreach unit $units model $models {
    if {![file exists $model]} {
      error "top timing: no $corner model of $unit ($model)"
    }
    read_liberty -corner $corner $model
    set cells [lmap cell [get_lib_cells -quiet ${unit}_$corner/*] {get_name $cell}]
    if {$cells ne [list $unit]} {
      error "top timing: $model holds cells {$cells}, not $unit"
    }
  }
}

# An instance without a Liberty cell would become an untimed black box, so the link
# refuses it. A bus of another width than the model's is only a warning in OpenSTA
# (a port size that does not match the net), and it would leave bits untimed, so any
# warning of the read or the link stops the run. with_output_to_variable would hide
# an error, so the output is redirected here directly.
proc checked_step {name body} {
  sta::redirect_string_begin
  set failed [catch {uplevel 1 $body} message]
  set text [sta::redirect_string_end]
  puts -nonewline $text
  if {$failed} {
    error "top timing: $name failed: $message"
  }
  set warnings [regexp -all -line {^Warning} $text]
  if {$warnings > 0} {
    error "top timing: $warnings warnings in $name"
  }
}
checked_step "netlist read" {read_verilog $::env(RESULTS_DIR)/1_2_yosys.v}
checked_step "link" {link_design -no_black_boxes $::env(DESIGN_NAME)}
read_sdc $::env(RESULTS_DIR)/1_synth.sdc

# Resets are not buffered before placement, so only data pins are timed here. The
# reset pins of the units hang on the same unbuffered net from the synchronizer, so
# they are left to layout too.
set sta_recovery_removal_checks_enabled 0

set cells 0
set unit_cells 0
set reset_pins {}
foreach unit $units {
  set count($unit) 0
}
foreach inst [get_cells *] {
  incr cells
  set type [get_property $inst ref_name]
  if {[info exists count($type)]} {
    incr count($type)
    incr unit_cells
    lappend reset_pins {*}[get_pins -quiet -of_objects $inst -filter "name == rst_n"]
  }
}
foreach unit $units {
  puts "top timing: $unit, $count($unit) instances"
  if {$count($unit) == 0} {
    error "top timing: no instance of $unit in the netlist"
  }
}
puts "top timing: [llength $reset_pins] unit reset pins not timed"
if {[llength $reset_pins] > 0} {
  set_false_path -to $reset_pins
}

# Unit instances are counted as macros. There are no wire parasitics here, because
# OpenSTA alone does not estimate them.
puts "Cell type report:"
puts "  Macro $unit_cells"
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
