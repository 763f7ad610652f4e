# One 450 MHz clock, with minimum and maximum delays on every other port
current_design $::env(DESIGN_NAME)

set clk_period 2222
create_clock -name core_clock -period $clk_period [get_ports clk]

# Port delays are timed against a virtual clock that arrives with the clock tree's
# insertion delay, because the flop on the far side of a port hangs on the same tree.
# Against the bare clock, a port registered at once fails hold by the whole insertion
# delay after clock tree synthesis. Before the tree is built, core_clock carries the
# same delay as ideal latency, so timing after synthesis and placement is unchanged.
set io_latency 100
create_clock -name io_clock -period $clk_period
set_clock_latency -source $io_latency [get_clocks io_clock]
set_clock_latency $io_latency [get_clocks core_clock]

# A neighbouring block keeps a quarter of the cycle for its own logic on each side.
set io_max [expr {0.25 * $clk_period}]
set io_min [expr {0.02 * $clk_period}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock io_clock $inputs
set_input_delay -min $io_min -clock io_clock $inputs
set_output_delay -max $io_max -clock io_clock [all_outputs]
set_output_delay -min $io_min -clock io_clock [all_outputs]

# At the top level rst_n only reaches rvr_reset_sync, which asserts asynchronously and
# releases on the clock, so the pin has no timing relation with the clock.
if {[info exists ::env(RVR_ASYNC_RESET)] && $::env(RVR_ASYNC_RESET)} {
  set_false_path -from [get_ports rst_n]
}
