# Timing of the top level with its units as black boxes, read by OpenSTA from the
# boundary models that the unit runs wrote (syn/timing.tcl)
define_corners {*}$::env(CORNERS)
foreach corner $::env(CORNERS) {
  foreach lib $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $lib
  }
}

# Every black-box unit needs its two models at every corner, the latest delays for
# setup and the earliest for hold (syn/timing.tcl), and each holds one cell named
# after its unit.
set units $::env(RVR_UNITS)
foreach corner $::env(CORNERS) {
  set models $::env(RVR_MODELS_$corner)
  if {[llength $models] != [llength $units]} {
    error "top timing: [llength $units] units but [llength $models] $corner models"
  }
  foreach unit $units model $models {
    regsub {\.lib$} $model _min.lib min_model
    foreach delay {max min} file [list $model $min_model] \
      library [list ${unit}_$corner ${unit}_${corner}_min] {
      if {![file exists $file]} {
        error "top timing: no $corner $delay model of $unit ($file)"
      }
      read_liberty -corner $corner -$delay $file
      set cells [lmap cell [get_lib_cells -quiet $library/*] {get_name $cell}]
      if {$cells ne [list $unit]} {
        error "top timing: $file holds cells {$cells}, not $unit"
      }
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

# Every unit takes its reset from a release flop of the synchronizer in the glue, and
# its model has recovery and removal arcs on rst_n, so the release is timed here.
set sta_recovery_removal_checks_enabled 1

set cells 0
set unit_cells {}
set reset_pins {}
foreach unit $units {
  set count($unit) 0
}
foreach inst [get_cells *] {
  incr cells
  set type [get_property $inst ref_name]
  if {[info exists count($type)]} {
    incr count($type)
    lappend unit_cells $inst
    lappend reset_pins {*}[get_pins -quiet -of_objects $inst -filter "name == rst_n"]
  }
}
foreach unit $units {
  puts "top timing: $unit, $count($unit) instances"
  if {$count($unit) == 0} {
    error "top timing: no instance of $unit in the netlist"
  }
}

# A reset pin without a recovery check would be a release timed nowhere.
set untimed 0
foreach pin $reset_pins {
  if {[llength [find_timing_paths -path_delay max -to $pin]] == 0} {
    puts "top timing: no recovery check at [get_full_name $pin]"
    incr untimed
  }
}
if {[llength $reset_pins] != [llength $unit_cells] || $untimed > 0} {
  error "top timing: [llength $unit_cells] units, [llength $reset_pins] reset pins,\
    $untimed of them untimed"
}
puts "top timing: [llength $reset_pins] unit reset pins timed"

# Unit instances are counted as macros. There are no wire parasitics here, because
# OpenSTA alone does not estimate them.
puts "Cell type report:"
puts "  Macro [llength $unit_cells]"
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

# between units, and the release of reset to them
proc unit_slack {label corner delay args} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner {*}$args]
  if {[llength $paths] == 0} {
    puts "$label $corner: no constrained path"
  } else {
    puts "$label $corner slack [get_property [lindex $paths 0] slack]"
  }
}
unit_slack "unit setup" WC max -from $unit_cells -to $unit_cells
unit_slack "unit hold" BC min -from $unit_cells -to $unit_cells
unit_slack "unit recovery" WC max -to $reset_pins
unit_slack "unit removal" BC min -to $reset_pins

report_tns -max
report_tns -min
report_checks -path_delay max -scenes WC -group_path_count 10 -format end
report_checks -path_delay max -scenes WC -fields {input_pin}
report_checks -path_delay min -scenes BC
report_checks -path_delay min -scenes BC -from $unit_cells -to $unit_cells
report_checks -path_delay max -scenes WC -to $reset_pins
report_checks -path_delay min -scenes BC -to $reset_pins
