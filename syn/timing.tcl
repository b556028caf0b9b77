source $::env(SCRIPTS_DIR)/load.tcl
set layout [env_var_exists_and_non_empty LAYOUT]

if { $layout } {
  load_design 6_final.odb 6_final.sdc
  read_spef [file join $::env(RESULTS_DIR) 6_final.spef]
  set_propagated_clock [all_clocks]
  sta::set_recovery_removal_checks_enabled 1
  set stem layout
} else {
  load_design 1_synth.odb 1_synth.sdc
  # The synchronized reset is one unbuffered net until placement, so recovery and
  # removal checks are left out here and only data pins are timed.
  sta::set_recovery_removal_checks_enabled 0
  set stem synth
}

set report_file [file join $::env(REPORTS_DIR) ${stem}_timing.rpt]
set summary_file [file join $::env(REPORTS_DIR) ${stem}_summary.txt]
set summary [open $summary_file w]

# CELLS, AREA AND MACROS
# Fill, decap and tap cells of the layout are left out of the count.
set cell_count 0
set macro_count 0
set area 0.0
set block [ord::get_db_block]
set units_per_micron [$block getDbUnitsPerMicron]
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [string match sg13g2_decap_* [$master getName]]
    || [string match sg13g2_fill_* [$master getName]] } {
    continue
  }
  incr cell_count
  if { [$master isBlock] } {
    incr macro_count
  }
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / $units_per_micron / $units_per_micron }]
}
puts $summary "design $::env(DESIGN_NICKNAME)"
puts $summary [format "clock_period_ns %.3f" [get_property [get_clocks clk] period]]
puts $summary "cells $cell_count"
puts $summary "macros $macro_count"
puts $summary [format "area_um2 %.0f" $area]
if { $layout } {
  set core [$block getCoreArea]
  set core_area [expr { double([$core dx]) * [$core dy] / $units_per_micron / $units_per_micron }]
  puts $summary [format "core_um2 %.0f" $core_area]
  puts $summary [format "utilization_pct %.1f" [expr { 100.0 * $area / $core_area }]]
}

# SLACK PER CORNER
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set slack [worst_slack -corner $corner -$min_max]
    set tns [total_negative_slack -corner $corner -$min_max]
    puts $summary [format "%s_%s_wns_ns %.3f" $corner $check $slack]
    puts $summary [format "%s_%s_tns_ns %.1f" $corner $check $tns]
  }
}

# ROUTING AND RESET TREE
# A signal net with two or more pins and no wire is counted as unrouted. The reset
# tree is every net that reaches an asynchronous reset pin from the reset input, and
# the buffers and inverters on it.
if { $layout } {
  set unrouted 0
  foreach net [$block getNets] {
    if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
      continue
    }
    if { [llength [$net getITerms]] + [llength [$net getBTerms]] < 2 } {
      continue
    }
    if { [$net getWire] eq "NULL" } {
      incr unrouted
    }
  }
  puts $summary "unrouted_nets $unrouted"

  # Walk back from the reset pins through buffers and inverters to the tree's root.
  set reset_pins [all_registers -async_pins]
  set frontier {}
  foreach pin $reset_pins {
    lappend frontier [[sta::sta_to_db_pin $pin] getNet]
  }
  set reset_nets {}
  set reset_cells {}
  set reset_fanout 0
  while { [llength $frontier] > 0 } {
    set net [lindex $frontier end]
    set frontier [lrange $frontier 0 end-1]
    if { [dict exists $reset_nets $net] } {
      continue
    }
    dict set reset_nets $net 1
    set loads 0
    set driver ""
    foreach iterm [$net getITerms] {
      if { [$iterm isInputSignal] } {
        incr loads
      } elseif { [$iterm isOutputSignal] } {
        set driver [$iterm getInst]
      }
    }
    # A flop without a reset in the RTL has its reset pin tied off.
    if { $driver ne "" && [string match sg13g2_tie* [[$driver getMaster] getName]] } {
      dict unset reset_nets $net
      continue
    }
    set reset_fanout [expr { max($reset_fanout, $loads) }]
    if { $driver eq "" } {
      continue
    }
    set inputs {}
    foreach iterm [$driver getITerms] {
      if { [$iterm isInputSignal] } {
        lappend inputs $iterm
      }
    }
    if { [llength $inputs] == 1 && ![[$driver getMaster] isSequential] } {
      lappend reset_cells $driver
      lappend frontier [[lindex $inputs 0] getNet]
    }
  }
  set tree_pins 0
  foreach pin $reset_pins {
    if { [dict exists $reset_nets [[sta::sta_to_db_pin $pin] getNet]] } {
      incr tree_pins
    }
  }
  set reset_nets [dict keys $reset_nets]
  puts $summary "reset_pins $tree_pins"
  puts $summary "reset_nets [llength $reset_nets]"
  puts $summary "reset_tree_cells [llength $reset_cells]"
  puts $summary "reset_max_fanout $reset_fanout"
  foreach corner $::env(CORNERS) {
    foreach {check min_max} {recovery max removal min} {
      set paths [find_timing_paths -corner $corner -path_delay $min_max -to $reset_pins \
        -group_path_count 1]
      if { [llength $paths] == 0 } {
        error "no $check path to a reset pin at the $corner corner"
      }
      puts $summary [format "%s_%s_wns_ns %.3f" $corner $check \
        [get_property [lindex $paths 0] slack]]
    }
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
if { $layout } {
  report_checks -corner fast -path_delay max -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout cap slew input_pins} -digits 3 >> $report_file
  report_checks -corner slow -path_delay min -group_path_count 20 -endpoint_path_count 1 \
    -fields {fanout cap slew input_pins} -digits 3 >> $report_file
}
report_check_types -max_slew -max_capacitance -max_fanout -violators >> $report_file

puts [exec cat $summary_file]
