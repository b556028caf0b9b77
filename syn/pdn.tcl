set box_role [env_var_or_empty HARDENED_BOX_ROLE]

if { $box_role eq "block" } {
  # HARDENED BOX
  # The box keeps to Metal1 rails and TopMetal1 stripes, which are its supply pins, and
  # leaves TopMetal2 to the fabric above it.
  add_global_connection -net {VDD} -pin_pattern {^VDD$} -power
  add_global_connection -net {VSS} -pin_pattern {^VSS$} -ground
  global_connect
  set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}
  define_pdn_grid -name {grid} -voltage_domains {CORE} -pins {TopMetal1}
  add_pdn_stripe -grid {grid} -layer {Metal1} -width {0.44} -pitch {7.56} -offset {0} \
    -followpins
  add_pdn_stripe -grid {grid} -layer {TopMetal1} -width {2.200} -pitch {37.8} \
    -offset {13.600}
  add_pdn_connect -grid {grid} -layers {Metal1 TopMetal1}
  return
}

source $::env(PLATFORM_DIR)/pdn.tcl

# BOXES IN THE FABRIC
# The TopMetal2 stripes of the fabric run over every box and drop onto its TopMetal1
# supply pins.
if { $box_role eq "top" } {
  define_pdn_grid -name {box_grid} -voltage_domains {CORE} -macro -cells {uk_box} \
    -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
  add_pdn_connect -grid {box_grid} -layers {TopMetal1 TopMetal2}
}

# SRAM MACRO GRID
# The macros bring their supplies out as vertical Metal4 straps. Metal5 stripes join
# them and reach up to the TopMetal1 stripes of the core grid.
add_global_connection -net {VDD} -pin_pattern {^VDD!$} -power
add_global_connection -net {VDD} -pin_pattern {^VDDARRAY!$} -power
add_global_connection -net {VSS} -pin_pattern {^VSS!$} -ground
global_connect

set sram_masters {}
foreach inst [[ord::get_db_block] getInsts] {
  set master [[$inst getMaster] getName]
  if { [string match RM_IHPSG13_* $master] } {
    lappend sram_masters $master
  }
}

if { [llength $sram_masters] > 0 } {
  define_pdn_grid -name {sram_grid} -voltage_domains {CORE} -macro \
    -cells [lsort -unique $sram_masters] -halo {2.0 2.0 2.0 2.0} -grid_over_boundary
  add_pdn_stripe -grid {sram_grid} -layer {Metal5} -width {2.0} -pitch {10.0} -offset {3.0}
  add_pdn_connect -grid {sram_grid} -layers {Metal4 Metal5}
  add_pdn_connect -grid {sram_grid} -layers {Metal5 TopMetal1}
}
