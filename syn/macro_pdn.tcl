# Power grid of a part laid out as a macro for its glue (RVR_LAYOUT=macro)

# The platform's block grid is sourced unchanged, so that its M5 straps, which become
# the abstract's power pins, stay as the glue's grid expects them.
source $::env(PLATFORM_DIR)/openRoad/pdn/BLOCK_grid_strategy.tcl

# The block grid has no rule for macros inside the block, which leaves their M4 power
# pins unconnected and fails the power check (PSM-0069). We add the rule that the
# platform's full-chip grid gives its macros, a via from M4 up to the M5 straps.
define_pdn_grid -name {macro} -voltage_domains {CORE} -macro -default \
  -halo "$::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y) $::env(MACRO_ROWS_HALO_X) $::env(MACRO_ROWS_HALO_Y)"
add_pdn_connect -grid {macro} -layers {M4 M5}
