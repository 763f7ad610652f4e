# One 450 MHz clock, with minimum and maximum delays on every other port
current_design $::env(DESIGN_NAME)

set clk_period 2222
create_clock -name core_clock -period $clk_period [get_ports clk]

# Port delays count from the clock pin of one of the block's own registers, the first
# by name, because the register on the far side of a port hangs on the same clock
# tree. Once the tree is built that reference arrives with the tree's own insertion
# delay at each corner, which no fixed latency on a virtual clock can match at both.
# Before clock tree synthesis the clock is ideal and the reference adds nothing.
set reference ""
foreach pin [all_registers -edge_triggered -clock_pins] {
  if {$reference eq "" || [string compare [get_full_name $pin] [get_full_name $reference]] < 0} {
    set reference $pin
  }
}
if {$reference eq ""} {
  error "constraint.sdc: $::env(DESIGN_NAME) has no register to time its ports from"
}

# A neighbouring block keeps a quarter of the cycle for its own logic on each side.
# For hold the two sides meet at io_min after the edge: an input may change no earlier
# than that, and an output must not change before it, hence the negative minimum on
# outputs. A positive minimum there would credit the same margin on both sides.
set io_max [expr {0.25 * $clk_period}]
set io_min [expr {0.02 * $clk_period}]

set inputs [all_inputs -no_clocks]
set_input_delay -max $io_max -clock core_clock -reference_pin $reference $inputs
set_input_delay -min $io_min -clock core_clock -reference_pin $reference $inputs
set_output_delay -max $io_max -clock core_clock -reference_pin $reference [all_outputs]
set_output_delay -min [expr {-$io_min}] -clock core_clock -reference_pin $reference [all_outputs]

# Port drive and load
# An input is driven by a small buffer of the neighbour, and an output sees a few gate
# inputs and the wire to them. Fix the cell names here if the flow changes its VT.
set drive_cell BUFx2_ASAP7_75t_R
set port_load 5
if {[llength [get_lib_cells -quiet */$drive_cell]] == 0} {
  error "constraint.sdc: no library cell $drive_cell for the port drive"
}
set_driving_cell -lib_cell $drive_cell -pin Y $inputs
set_load $port_load [all_outputs]

# Broadcast loads
# These unit outputs fan out across the router, so each carries one port load per
# unit pin that it reaches in rvr_router at the RADIX of the run: every input port,
# every output port, or the tiles of an input's row. The row bus counts one more for
# the reconfiguration controller, which reads its valid, head and epoch bits.
set broadcast_receivers {
  lnk_role_q {$radix + 2}
  rcf_entry_q {$radix + 1}
  rcf_fence_vc_q {$radix}
  rte_slot_hint_q {$radix}
  cfg_hint_send_q {$radix}
  cfg_occ_thresh_q {$radix}
  rte_occ_bc_q {$radix}
  rte_hint_bc_q {$radix}
  cfg_own_group_q {$radix}
  cfg_own_router_q {$radix}
  cfg_hop_limit_q {$radix}
  cfg_class_mode_q {$radix}
  cfg_class_bias_q {$radix}
  cfg_hint_age_q {$radix}
  cfg_bank_state_q {$radix}
  lnk_usable_q {$radix}
  lnk_live_q {$radix}
  lnk_off_q {$radix}
  lnk_version_q {$radix}
  cfg_tbl_wr_* {$radix}
  cfg_tbl_rd_* {$radix}
  inp_row_*_s6 {$tile_dim + 1}
}
set radix ""
if {[info exists ::env(VERILOG_TOP_PARAMS)]} {
  foreach {name value} $::env(VERILOG_TOP_PARAMS) {
    if {$name eq "RADIX"} {
      set radix $value
    }
  }
}
foreach port [all_outputs] {
  regsub {\[[0-9]+\]$} [get_full_name $port] "" base
  foreach {pattern receivers} $broadcast_receivers {
    if {![string match $pattern $base]} continue
    if {$radix eq ""} {
      error "constraint.sdc: broadcast output $base in a run without RADIX"
    }
    set port_bits 0
    while {(1 << $port_bits) < $radix} {
      incr port_bits
    }
    set tile_dim [expr {1 << ($port_bits / 2)}]
    set_load [expr "$port_load * ($receivers)"] $port
    break
  }
}

# At the top level rst_n only reaches rvr_reset_sync, which asserts asynchronously and
# releases on the clock, so the pin has no timing relation with the clock.
if {[info exists ::env(RVR_ASYNC_RESET)] && $::env(RVR_ASYNC_RESET)} {
  set_false_path -from [get_ports rst_n]
}
