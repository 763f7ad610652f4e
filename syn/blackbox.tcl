# Parameters of the black-box unit cells, sourced by the flow after elaboration
#
# slang leaves every parameter of a black-box instance on its cell, the derived
# localparams included, and write_verilog prints them as #(...), which the Verilog
# reader of OpenSTA rejects. We drop them here, because each unit is timed from one
# boundary model built at the product sizes. That holds only while every instance of
# a unit has the same parameters, so a unit whose instances differ stops the run.
#
# A module with several kinds of instance, such as the input port's lists, becomes
# one box per kind instead (RVR_BOX_KINDS). slang gives a box module the ports of the
# first instance it meets and cuts the ports of every other instance to those widths,
# and a class 0 list has wider ports than the others. So the glue elaborates that
# module in full, and each instance here becomes a box named after its kind.

# cell name -> its type, then its parameter lines, for every cell in the selection
proc box_cells {selection} {
  set cells [dict create]
  set cell ""
  foreach line [split [tee -q -s result.string dump $selection] "\n"] {
    if {[regexp {^\s*cell\s+\\?(\S+)\s+(\S+)} $line -> type name]} {
      set cell $name
      dict set cells $cell [list $type]
    } elseif {$cell ne "" && [regexp {^\s*parameter\s} $line]} {
      dict lappend cells $cell [string trim $line]
    }
  }

  set count [llength [split [string trim [tee -q -s result.string select -list $selection]] "\n"]]
  if {[dict size $cells] != $count} {
    error "blackbox: $count cells in $selection, but only [dict size $cells] names"
  }
  return $cells
}

proc blackbox_params {type} {
  set params [dict create]
  dict for {cell fields} [box_cells */t:$type] {
    dict set params $cell [lrange $fields 1 end]
  }
  return $params
}

# RVR_BOX_KINDS: the module, its parameter that sets the kind, and a kind name per value
if {[env_var_exists_and_non_empty RVR_BOX_KINDS]} {
  set kinds [lassign $::env(RVR_BOX_KINDS) type param]

  # The parameter of each instance comes from a second read with the module boxed.
  design -save elaborated
  design -reset
  set boxes [env_var_or_empty SYNTH_BLACKBOXES]
  set ::env(SYNTH_BLACKBOXES) [concat $boxes $type]
  read_design_sources
  set ::env(SYNTH_BLACKBOXES) $boxes
  set values [dict create]
  dict for {cell lines} [blackbox_params $type] {
    if {![regexp "\\\\$param (\\S+)" [join $lines "\n"] -> value]} {
      error "blackbox: $cell of $type has no parameter $param"
    }
    dict set values $cell $value
  }
  design -load elaborated

  set instances [box_cells */t:$type\$*]
  if {[dict size $instances] != [dict size $values]} {
    error "blackbox: [dict size $instances] instances of $type elaborated, [dict size $values] boxed"
  }
  set counts [dict create]
  dict for {cell fields} $instances {
    if {![dict exists $values $cell]} {
      error "blackbox: $cell of $type was not boxed in the second read"
    }
    set value [dict get $values $cell]
    if {![dict exists $kinds $value]} {
      error "blackbox: $cell has $param $value, for which RVR_BOX_KINDS names no kind"
    }
    set kind [dict get $kinds $value]
    set module [lindex $fields 0]
    if {![dict exists $counts $kind]} {
      copy $module $kind
      blackbox =$kind
    }
    chtype -map $module $kind
    dict incr counts $kind
  }
  hierarchy -check -top $::env(DESIGN_NAME)
  dict for {kind count} $counts {
    puts "blackbox: $count cells of $type are $kind"
  }
}

if {[env_var_exists_and_non_empty SYNTH_BLACKBOXES]} {
  foreach type $::env(SYNTH_BLACKBOXES) {
    set params [blackbox_params $type]
    if {[dict size $params] == 0} {
      error "blackbox: no instance of $type in $::env(DESIGN_NAME)"
    }

    set first [lindex [dict keys $params] 0]
    set reference [dict get $params $first]
    dict for {cell lines} $params {
      if {$lines ne $reference} {
        error "blackbox: $cell has other parameters than $first, so one model of\
          $type cannot stand for both"
      }
    }

    set names {}
    dict for {cell lines} $params {
      foreach line $lines {
        if {![regexp {\\(\S+)} $line -> name]} {
          error "blackbox: unparsed parameter line of $cell: $line"
        }
        if {[lsearch -exact $names $name] < 0} {
          lappend names $name
        }
      }
    }
    foreach name $names {
      setparam -unset $name */t:$type
    }

    set left 0
    dict for {cell lines} [blackbox_params $type] {
      incr left [llength $lines]
    }
    if {$left > 0} {
      error "blackbox: $left parameters left on the cells of $type"
    }
    set sets [llength [lsort -unique [dict values $params]]]
    puts "blackbox: $type, [dict size $params] cells, $sets parameter sets,\
      [llength $names] parameters removed"
  }
}
