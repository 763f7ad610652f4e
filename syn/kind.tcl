# A part run of one kind of a module, sourced by the flow after elaboration
#
# The kind's stub (RVR_STUB) holds one instance of the module with the kind's
# parameters and has no ports. The module of that instance takes the stub's name and
# becomes the top, so the layout, its LEF macro and its timing models carry the name
# that the glue's netlist gives the kind.
set kind $::env(DESIGN_NAME)
select -assert-count 1 $kind/c:*
if {![regexp {cell\s+\\?(\S+)} [tee -q -s result.string dump $kind/c:*] -> module]} {
  error "kind: no instance in the stub of $kind"
}

yosys rename $kind ${kind}_stub
yosys rename $module $kind
hierarchy -check -top $kind
puts "kind: $module is $kind"
