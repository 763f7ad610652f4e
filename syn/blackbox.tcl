# Parameters of the black-box unit cells, sourced by the flow after elaboration
#
# slang leaves every parameter of a black-box instance on its cell, the derived
# localparams included, and write_verilog prints them as #(...), which the Verilog
# reader of OpenSTA rejects. We drop them here, because each unit is timed from one
# boundary model built at the product sizes. That holds only while every instance of
# a unit has the same parameters, so a unit whose instances differ stops the run.
#
# The list manager's glue boxes two kinds of list, one module with two parameter
# sets. Its run names that module in RVR_BOX_KINDS, which lets the instances differ,
# and the cells lose their parameters all the same. Only its cell count holds then,
# because one model or abstract cannot stand for both kinds.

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

set kinds {}
if {[env_var_exists_and_non_empty RVR_BOX_KINDS]} {
  set kinds $::env(RVR_BOX_KINDS)
}

if {[env_var_exists_and_non_empty SYNTH_BLACKBOXES]} {
  foreach type $::env(SYNTH_BLACKBOXES) {
    set params [blackbox_params $type]
    if {[dict size $params] == 0} {
      error "blackbox: no instance of $type in $::env(DESIGN_NAME)"
    }

    set first [lindex [dict keys $params] 0]
    set reference [dict get $params $first]
    set several [expr {[lsearch -exact $kinds $type] >= 0}]
    dict for {cell lines} $params {
      if {$lines ne $reference && !$several} {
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
