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

# Boundary model of the block, which the top-level run reads in its place. For every
# port bus it keeps the worst setup time into the block and the worst clock-to-output
# delay, from the slack against the SDC's port delays, so a path straight through the
# block is counted with the port budget of the other side. OpenSTA's own
# write_timing_model took over ten minutes on a 15,000-cell block, so it is not used.
proc port_buses {direction} {
  set buses [dict create]
  foreach port [get_ports *] {
    if {[get_property $port direction] ne $direction} continue
    set name [get_full_name $port]
    if {$name eq "clk"} continue
    if {![regexp {^(.*)\[([0-9]+)\]$} $name -> base index]} {
      set base $name
      set index ""
    }
    dict lappend buses $base [list $port $index]
  }
  return $buses
}

proc worst_slack {corner args} {
  set paths [find_timing_paths -path_delay max -scenes $corner {*}$args]
  if {[llength $paths] == 0} { return "" }
  return [get_property [lindex $paths 0] slack]
}

proc write_boundary_model {corner file} {
  set design $::env(DESIGN_NAME)
  set period [get_property [get_clocks core_clock] period]
  set budget [expr {0.25 * $period}]
  set out [open $file w]
  puts $out "library (${design}_$corner) {"
  puts $out "  delay_model : table_lookup;"
  puts $out "  time_unit : \"1ps\";"
  puts $out "  capacitive_load_unit (1, ff);"
  puts $out "  voltage_unit : \"1V\";"
  puts $out "  current_unit : \"1mA\";"
  puts $out "  nom_voltage : 0.7;"
  puts $out "  cell ($design) {"
  puts $out "    is_macro_cell : true;"
  puts $out "    pin (clk) { direction : input; clock : true; capacitance : 1; }"
  foreach direction {input output} {
    dict for {base members} [port_buses $direction] {
      set ports {}
      set indexes {}
      foreach member $members {
        lappend ports [lindex $member 0]
        if {[lindex $member 1] ne ""} { lappend indexes [lindex $member 1] }
      }
      if {$direction eq "input"} {
        set slack [worst_slack $corner -from $ports]
        set value [expr {$slack eq "" ? 0 : $period - $budget - $slack}]
        set arc "related_pin : \"clk\"; timing_type : setup_rising;\
          rise_constraint (scalar) { values (\"$value\"); }\
          fall_constraint (scalar) { values (\"$value\"); }"
      } else {
        set slack [worst_slack $corner -to $ports]
        set value [expr {$slack eq "" ? 0 : $period - $budget - $slack}]
        set arc "related_pin : \"clk\"; timing_type : rising_edge;\
          cell_rise (scalar) { values (\"$value\"); }\
          cell_fall (scalar) { values (\"$value\"); }\
          rise_transition (scalar) { values (\"20\"); }\
          fall_transition (scalar) { values (\"20\"); }"
      }
      set pin_text "direction : $direction; capacitance : 1; timing () { $arc }"
      if {[llength $indexes] == 0} {
        puts $out "    pin ($base) { $pin_text }"
      } else {
        set high [tcl::mathfunc::max {*}$indexes]
        set low [tcl::mathfunc::min {*}$indexes]
        puts $out "    type (${base}_type) { base_type : array; data_type : bit;\
          bit_width : [expr {$high - $low + 1}]; bit_from : $high; bit_to : $low; }"
        puts $out "    bus ($base) { bus_type : ${base}_type; direction : $direction;"
        puts $out "      pin (${base}\[$high:$low\]) { $pin_text } }"
      }
    }
  }
  puts $out "  }"
  puts $out "}"
  close $out
}

foreach corner $::env(CORNERS) {
  write_boundary_model $corner $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
}
