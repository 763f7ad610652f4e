# Cell counts and timing of the synthesized netlist, at the slow and fast corners
source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_2_yosys.v 1_synth.sdc

report_cell_usage

# Port buffers
# The layout buffers every port and repairs slew and capacitance before it places
# the cells. A broadcast load of the SDC only makes sense behind such a buffer, as it
# would otherwise land on the register and the logic that share the output's net, so
# the netlist is timed after the same two steps. The cell counts above are those of
# synthesis.
set_dont_use $::env(DONT_USE_CELLS)
buffer_ports
repair_design

# Resets have no buffer tree before placement, so only data pins are timed here.
set sta_recovery_removal_checks_enabled 0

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

# Boundary model
# The top-level run reads a model of the block in its place, two Liberty files per
# corner: one with the latest clock-to-output delays, read for setup, and one with
# the earliest, read for hold. Both hold the same setup and hold times of the inputs,
# taken from the block's own slack against the SDC's port delays, so a path straight
# through the block is counted with the port budget of the other side. Each port bus
# keeps its worst bit. OpenSTA's own write_timing_model took over ten minutes on a
# 15,000-cell block, so it is not used.
set period [get_property [get_clocks core_clock] period]
set budget [expr {0.25 * $period}]
set hold_margin [expr {0.02 * $period}]

# Output arcs are tables of the load on the net, timed at these loads in fF. They
# reach from a single pin to the broadcast loads of the SDC at radix 64.
set model_loads {1 5 40 320}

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

# Arrival at the pin and slack of the worst path of a delay kind, or nothing. The
# second point of a path from an input is the pin itself, past the driving cell.
proc worst_input_path {corner delay ports} {
  set paths [find_timing_paths -path_delay $delay -scenes $corner -from $ports]
  if {[llength $paths] == 0} {
    return {}
  }
  set path [lindex $paths 0]
  set points [get_property $path points]
  set point [lindex $points [expr {[llength $points] > 1 ? 1 : 0}]]
  return [list [get_property $point arrival] [get_property $path slack]]
}

# Worst slack and transition of every output port of a delay kind
proc output_ends {corner delay} {
  set scene [list [sta::find_scene $corner]]
  set ends [dict create]
  set outputs [all_outputs]
  set paths [find_timing_paths -path_delay $delay -scenes $corner -to $outputs \
    -group_path_count [llength $outputs] -endpoint_path_count 1]
  foreach path $paths {
    set name [get_full_name [get_property $path endpoint]]
    set vertex [$path vertex]
    set slews {}
    foreach edge {rise fall} {
      lappend slews [string trim [$vertex slew_scenes_string $edge $scene $delay 0 3]]
    }
    set slew [tcl::mathfunc::$delay {*}$slews]
    dict set ends $name [list [get_property $path slack] $slew]
  }
  return $ends
}

# capacitance of what an input port drives, after its port buffer
proc pin_capacitance {corner port} {
  set net [[[sta::get_port_pin $port] term] net]
  if {$net eq "NULL"} {
    return 0
  }
  return [expr {1e15 * [$net pin_capacitance [sta::find_scene $corner] max]}]
}

proc scalar {value} {
  return "(scalar) { values (\"[format %.2f $value]\"); }"
}

proc load_table {values} {
  return "(load) { values (\"[join [lmap value $values {format %.2f $value}] {, }]\"); }"
}

# input arcs, recovery and removal on rst_n
set input_arcs [dict create]
dict for {base members} [port_buses input] {
  set ports [lmap member $members {lindex $member 0}]
  foreach corner $::env(CORNERS) {
    set capacitance 0
    foreach port $ports {
      set capacitance [expr {max($capacitance, [pin_capacitance $corner $port])}]
    }
    set arcs {}
    if {$base eq "rst_n"} {
      # The block's layout assumes the release with the SDC's port delays, so the
      # model takes that budget, not a slack. Only the release, the rising edge of
      # the active-low reset, is checked.
      lappend arcs recovery_rising [expr {$period - $budget}] removal_rising $hold_margin
    } else {
      set setup [worst_input_path $corner max $ports]
      set hold [worst_input_path $corner min $ports]
      if {[llength $setup] > 0 && [llength $hold] > 0} {
        lassign $setup arrival slack
        lappend arcs setup_rising [expr {$period - $arrival - $slack}]
        lassign $hold arrival slack
        lappend arcs hold_rising [expr {$arrival - $slack}]
      }
    }
    dict set input_arcs $base $corner [list $capacitance $arcs]
  }
}

# output arcs at each load
set output_ends [dict create]
foreach load $model_loads {
  set_load $load [all_outputs]
  foreach corner $::env(CORNERS) {
    foreach delay {max min} {
      dict set output_ends $load $corner $delay [output_ends $corner $delay]
    }
  }
}

proc write_boundary_model {corner kind file} {
  global period budget hold_margin model_loads input_arcs output_ends
  set design $::env(DESIGN_NAME)
  set library ${design}_$corner[expr {$kind eq "min" ? "_min" : ""}]
  set out [open $file w]
  puts $out "library ($library) {"
  puts $out "  delay_model : table_lookup;"
  puts $out "  time_unit : \"1ps\";"
  puts $out "  capacitive_load_unit (1, ff);"
  puts $out "  voltage_unit : \"1V\";"
  puts $out "  current_unit : \"1mA\";"
  puts $out "  nom_voltage : 0.7;"
  puts $out "  lu_table_template (load) { variable_1 : total_output_net_capacitance;\
    index_1 (\"[join $model_loads {, }]\"); }"
  puts $out "  cell ($design) {"
  puts $out "    is_macro_cell : true;"
  puts $out "    pin (clk) { direction : input; clock : true; capacitance : 1; }"
  set pins {}
  dict for {base members} [port_buses input] {
    lassign [dict get $input_arcs $base $corner] capacitance arcs
    set text "direction : input; capacitance : [format %.3f $capacitance];"
    foreach {type value} $arcs {
      set constraints "rise_constraint [scalar $value]"
      if {![string match re* $type]} {
        append constraints " fall_constraint [scalar $value]"
      }
      append text " timing () { related_pin : \"clk\"; timing_type : $type; $constraints }"
    }
    lappend pins $base input $members $text
  }
  dict for {base members} [port_buses output] {
    set delays {}
    set slews {}
    foreach load $model_loads {
      set ends [dict get $output_ends $load $corner $kind]
      set worst ""
      foreach member $members {
        set name [get_full_name [lindex $member 0]]
        if {![dict exists $ends $name]} continue
        lassign [dict get $ends $name] slack slew
        if {$worst eq "" || $slack < [lindex $worst 0]} {
          set worst [list $slack $slew]
        }
      }
      if {$worst eq ""} break
      lassign $worst slack slew
      lappend delays [expr {$kind eq "max" ? $period - $budget - $slack : $hold_margin + $slack}]
      lappend slews $slew
    }
    set text "direction : output;"
    if {[llength $delays] == [llength $model_loads]} {
      append text " timing () { related_pin : \"clk\"; timing_type : rising_edge;\
        cell_rise [load_table $delays] cell_fall [load_table $delays]\
        rise_transition [load_table $slews] fall_transition [load_table $slews] }"
    }
    lappend pins $base output $members $text
  }
  foreach {base direction members text} $pins {
    set indexes {}
    foreach member $members {
      if {[lindex $member 1] ne ""} {
        lappend indexes [lindex $member 1]
      }
    }
    if {[llength $indexes] == 0} {
      puts $out "    pin ($base) { $text }"
    } else {
      set high [tcl::mathfunc::max {*}$indexes]
      set low [tcl::mathfunc::min {*}$indexes]
      puts $out "    type (${base}_type) { base_type : array; data_type : bit;\
        bit_width : [expr {$high - $low + 1}]; bit_from : $high; bit_to : $low; }"
      puts $out "    bus ($base) { bus_type : ${base}_type; direction : $direction;"
      puts $out "      pin (${base}\[$high:$low\]) { $text } }"
    }
  }
  puts $out "  }"
  puts $out "}"
  close $out
}

foreach corner $::env(CORNERS) {
  write_boundary_model $corner max $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_$corner.lib
  write_boundary_model $corner min $::env(RESULTS_DIR)/$::env(DESIGN_NAME)_${corner}_min.lib
}
