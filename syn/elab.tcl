# Elaboration checks of make elab: latches, loops, drivers, and arrays too large for flops
yosys -import

set top $::env(ELAB_TOP)
set blackboxes {}
foreach module [split [string trim $::env(ELAB_BLACKBOX)]] {
  if {$module ne ""} {
    lappend blackboxes --blackboxed-module $module
  }
}

# slang flattens the design as it elaborates, so check sees loops across modules.
read_slang --top $top {*}$::env(ELAB_PARAMS) {*}$blackboxes -f $::env(ELAB_FLIST)
hierarchy -check -top $top
yosys proc

select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr
check -assert

# The flow keeps arrays of up to 4,096 bits as flops, so a larger one must sit in a
# RAM wrapper, whose flop array is only the simulation model.
yosys memory_collect
set large 0
foreach path [split [string trim [tee -q -s result.string select -list t:\$mem_v2]] "\n"] {
  if {$path eq ""} {
    continue
  }
  set slash [string first / $path]
  set module [string range $path 0 [expr {$slash - 1}]]
  set cell [string range $path [expr {$slash + 1}] end]
  set source [rtlil::get_attr -string $module $cell src]
  if {[regexp {rvr_(sram_sp|rf_1r1w)\.v} $source]} {
    continue
  }
  set bits [expr {[rtlil::get_param -uint $module $cell SIZE] \
    * [rtlil::get_param -uint $module $cell WIDTH]}]
  if {$bits > 4096} {
    puts "elab: $cell ($source) holds $bits bits outside the RAM wrappers"
    incr large
  }
}
if {$large > 0} {
  error "$large arrays over 4096 bits outside rvr_sram_sp and rvr_rf_1r1w"
}

tee -q -o $::env(ELAB_STAT) stat -top $top
