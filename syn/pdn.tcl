# Power grid with the SRAM macros

source $::env(PLATFORM_DIR)/pdn.tcl

# Join the macro supplies to the core nets
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# Count the macros
set macro_count 0
foreach inst [[ord::get_db_block] getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macro_count
  }
}

# Strap the Metal4 pins of every macro with Metal5 up to the core grid
if {$macro_count > 0} {
  define_pdn_grid -macro -default -name {sram} -voltage_domains {CORE} \
    -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram} -layer {Metal5} -width {2.81} -pitch {20.0} -offset {5.0}
  add_pdn_connect -grid {sram} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram} -layers {Metal5 TopMetal1}
}
