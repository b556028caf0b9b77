source $::env(SCRIPTS_DIR)/load.tcl
load_design 1_synth.odb 1_synth.sdc

# The synchronized reset is one unbuffered net until placement, so recovery and
# removal checks are left out here and only data pins are timed.
sta::set_recovery_removal_checks_enabled 0

set report_file [file join $::env(REPORTS_DIR) synth_timing.rpt]
set summary_file [file join $::env(REPORTS_DIR) synth_summary.txt]
set summary [open $summary_file w]

# CELLS, AREA AND MACROS
set cell_count 0
set macro_count 0
set area 0.0
set block [ord::get_db_block]
set units_per_micron [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  incr cell_count
  if { [$master isBlock] } {
    incr macro_count
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $units_per_micron / $units_per_micron }]
}
puts $summary "design $::env(DESIGN_NICKNAME)"
puts $summary "cells $cell_count"
puts $summary "macros $macro_count"
puts $summary [format "area_um2 %.0f" $area]

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -corner $corner -$min_max]
    set tns [total_negative_slack -corner $corner -$min_max]
    puts $summary [format "%s_%s_wns_ns %.3f" $corner $check $slack]
    puts $summary [format "%s_%s_tns_ns %.1f" $corner $check $tns]
  }
}

# The macros' input hold times are met by hold buffers after clock tree
# synthesis, so hold at flip-flops and outputs is also given on its own.
set cell_endpoints [all_outputs]
foreach register [all_registers -cells] {
  if { ![string match RM_IHPSG13_* [get_property $register ref_name]] } {
    lappend cell_endpoints {*}[get_pins -of_objects $register -filter "direction == input"]
  }
}
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -corner $corner -path_delay min -to $cell_endpoints \
    -group_path_count 1]
  set slack [get_property [lindex $paths 0] slack]
  puts $summary [format "%s_hold_wns_cells_ns %.3f" $corner $slack]
}

# Port paths at the slow corner, to add up paths that cross between units
set groups [list in_to_reg [list -from [all_inputs -no_clocks]] reg_to_out [list -to [all_outputs]]]
foreach {name selection} $groups {
  set paths [find_timing_paths -corner slow -path_delay max {*}$selection -group_path_count 1]
  if { [llength $paths] > 0 } {
    puts $summary [format "slow_setup_%s_ns %.3f" $name [get_property [lindex $paths 0] slack]]
  }
}
close $summary

# FAILING PATHS
report_checks -corner slow -path_delay max -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew input_pins} -digits 3 > $report_file
report_checks -corner fast -path_delay min -group_path_count 20 -endpoint_path_count 1 \
  -fields {fanout cap slew input_pins} -digits 3 >> $report_file
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report_file

puts [exec cat $summary_file]
