# Power grid of the core and the SRAM macros

# Build the platform's grid of the standard cells
source $::env(PLATFORM_DIR)/pdn.tcl

# Join the macro supply pins to the core nets
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

# Strap every macro with Metal5 across its Metal4 supply pins
define_pdn_grid -macro -name sram -voltage_domains {CORE} -cells {RM_IHPSG13_.*} \
  -grid_over_boundary
add_pdn_stripe -grid sram -layer Metal5 -width 2.0 -pitch 50.0 -offset 10.0
add_pdn_connect -grid sram -layers {Metal4 Metal5}
add_pdn_connect -grid sram -layers {Metal5 TopMetal1}
