# Power grid of a glue with its parts as macros
#
# This is the platform's grid for blocks with macros (BLOCKS_grid_strategy.tcl), with
# one change. There the M1 and M2 followpins are joined by via arrays at the minimum
# cut pitch along every rail, 2.5 million cuts on the departure network's 225 um die,
# which doubled the detailed router's memory there. A glue's core is mostly channels
# between macros, so we space those cuts at 0.54 um.
source $::env(SCRIPTS_DIR)/util.tcl

add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground
set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# standard cell grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}
add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring
add_pdn_connect -grid {top} -layers {M1 M2} -cut_pitch 0.54
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# parts, whose M5 power pins take the M6 straps
set parts {}
foreach macro [find_macros] {
  dict set parts [[$macro getMaster] getName] 1
}
define_pdn_grid -macro -cells [dict keys $parts] \
  -halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)" \
  -voltage_domains {CORE} -name {parts}
add_pdn_connect -grid {parts} -layers {M5 M6}
