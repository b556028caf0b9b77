define_corners slow fast
foreach lib $::env(SLOW_LIBS) {
  read_liberty -corner slow $lib
}
foreach lib $::env(FAST_LIBS) {
  read_liberty -corner fast $lib
}
foreach netlist $::env(BLOCK_NETLISTS) {
  read_verilog $netlist
}
link_design uk_min
read_sdc $::env(SDC_FILE)
sta::set_thread_count $::env(THREADS)

# The synchronized reset is one unbuffered net until placement, so recovery and
# removal checks are left out here and only data pins are timed.
set sta_recovery_removal_checks_enabled 0

set summary [open [file join $::env(REPORTS_DIR) synth_summary.txt] w]
set report_file [file join $::env(REPORTS_DIR) synth_timing.rpt]

# CELLS, AREA AND MACROS
set cell_count 0
set macro_count 0
set area 0.0
set cell_areas [dict create]
set iterator [sta::leaf_instance_iterator]
while { [$iterator has_next] } {
  set instance [$iterator next]
  set cell [$instance liberty_cell]
  if { $cell eq "NULL" } {
    error "[get_full_name $instance] has no Liberty cell"
  }
  set name [get_name $cell]
  if { ![dict exists $cell_areas $name] } {
    dict set cell_areas $name [get_property $cell area]
  }
  incr cell_count
  if { [string match RM_IHPSG13_* $name] } {
    incr macro_count
  }
  set area [expr { $area + [dict get $cell_areas $name] }]
}
$iterator finish
puts $summary "design uk_min_n$::env(NUM_PORTS)"
puts $summary "cells $cell_count"
puts $summary "macros $macro_count"
puts $summary [format "area_um2 %.0f" $area]
flush $summary

# SLACK PER CORNER
foreach corner {slow fast} {
  foreach {check min_max} {setup max hold min} {
    puts $summary [format "%s_%s_wns_ns %.3f" $corner $check \
      [worst_slack -corner $corner -$min_max]]
    puts $summary [format "%s_%s_tns_ns %.1f" $corner $check \
      [total_negative_slack -corner $corner -$min_max]]
  }
}
flush $summary
report_checks -corner slow -path_delay max -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout input_pins} -digits 3 > $report_file
report_checks -corner fast -path_delay min -group_path_count 10 -endpoint_path_count 1 \
  -fields {fanout input_pins} -digits 3 >> $report_file

# PATHS BETWEEN UNITS
# Every top-level instance is a unit, the fault pipes and the reset synchronizer
# included, and the top's own cells count as one more. A pin inside a unit that
# loads a top-level net driven from another unit lies on paths between units only,
# so the worst slack of such pins is the worst path between units. Port paths, which
# the unit runs time against their budgets, are left out.
proc unit_of { pin } {
  set cell_name [file dirname [get_full_name $pin]]
  set slash [string first / $cell_name]
  if { $slash < 0 } {
    return uk_min
  }
  set instance_name [string range $cell_name 0 [expr { $slash - 1 }]]
  if { ![dict exists $::units $instance_name] } {
    set instance [get_cells [string map {[ \\[ ] \\]} $instance_name]]
    dict set ::units $instance_name \
      [lindex [split [get_property $instance ref_name] {$}] 0]/$instance_name
  }
  return [dict get $::units $instance_name]
}
set units [dict create]

set entries [dict create]
foreach net [get_nets *] {
  set drivers {}
  set loads {}
  set iterator [$net connected_pin_iterator]
  while { [$iterator has_next] } {
    set pin [$iterator next]
    if { ![$pin is_leaf] } {
      continue
    }
    if { [get_property $pin direction] eq "output" } {
      lappend drivers [unit_of $pin]
    } else {
      lappend loads $pin
    }
  }
  $iterator finish
  if { [llength $drivers] != 1 } {
    continue
  }
  foreach pin $loads {
    set unit [unit_of $pin]
    if { $unit ne [lindex $drivers 0] } {
      dict lappend entries [lindex [split $unit /] 0] $pin
    }
  }
}

dict for {unit pins} $entries {
  foreach {check min_max} {setup max hold min} {
    set worst_pin ""
    set worst INF
    foreach pin $pins {
      set slack [get_property $pin slack_$min_max]
      if { $slack ne "INF" && ($worst eq "INF" || $slack < $worst) } {
        set worst $slack
        set worst_pin $pin
      }
    }
    if { $worst_pin eq "" } {
      puts $summary "between_units_${check}_into_$unit none [llength $pins]"
      continue
    }
    set path [lindex [find_timing_paths -path_delay $min_max -through $worst_pin] 0]
    puts $summary [format "between_units_%s_into_%s %.3f %d %s %s" $check $unit \
      [get_property $path slack] [llength $pins] \
      [get_full_name [get_property $path startpoint]] \
      [get_full_name [get_property $path endpoint]]]
    flush $summary
    sta::redirect_file_append_begin $report_file
    sta::report_path_ends $path
    sta::redirect_file_end
  }
}
close $summary
