# Parameters of the black-box unit cells, sourced by the flow after elaboration
#
# slang leaves every parameter of a black-box instance on its cell, the derived
# localparams included, and write_verilog prints them as #(...), which the Verilog
# reader of OpenSTA rejects. We drop them here, because each unit is timed from one
# boundary model built at the product sizes. That holds only while every instance of
# a unit has the same parameters, so a unit whose instances differ stops the run.

proc blackbox_params {type} {
  set params [dict create]
  set cell ""
  foreach line [split [tee -q -s result.string dump */t:$type] "\n"] {
    if {[regexp {^\s*cell\s+\S+\s+(\S+)} $line -> name]} {
      set cell $name
      dict set params $cell {}
    } elseif {$cell ne "" && [regexp {^\s*parameter\s} $line]} {
      dict lappend params $cell [string trim $line]
    }
  }
  return $params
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
    foreach line $reference {
      if {![regexp {\\(\S+)} $line -> name]} {
        error "blackbox: unparsed parameter line of $first: $line"
      }
      lappend names $name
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
    puts "blackbox: $type, [dict size $params] cells, [llength $names] parameters removed"
  }
}
