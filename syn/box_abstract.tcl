source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# ABSTRACT OF THE BOX BLOCK
# The flow's abstract covers each layer that holds any shape with one obstruction over the
# whole box. The box routes up to Metal3, and on Metal4 and Metal5 it has only the pads of
# its supply via stacks, so those two layers take the exact shapes from a second abstract
# written without bloat. The fabric then routes across the box between the pads.
set lef_file [file join $::env(RESULTS_DIR) $::env(DESIGN_NAME).lef]
set exact_file [file join $::env(RESULTS_DIR) $::env(DESIGN_NAME)_exact.lef]
set open_layers {Metal4 Metal5}

write_abstract_lef -bloat_occupied_layers $lef_file
write_abstract_lef -bloat_factor 0 $exact_file

proc read_lines { path } {
  set channel [open $path r]
  set lines [split [read $channel] \n]
  close $channel
  return $lines
}

# Obstruction lines of each layer in the exact abstract
set exact_shapes [dict create]
set in_obstructions 0
set layer ""
foreach line [read_lines $exact_file] {
  if { [regexp {^  OBS} $line] } {
    set in_obstructions 1
  } elseif { $in_obstructions && [regexp {^  END} $line] } {
    set in_obstructions 0
  } elseif { $in_obstructions && [regexp {^\s+LAYER (\S+) ;} $line -> layer] } {
    dict set exact_shapes $layer {}
  } elseif { $in_obstructions } {
    dict lappend exact_shapes $layer $line
  }
}

# Bloated abstract with the open layers replaced
set output {}
set in_obstructions 0
set skip 0
foreach line [read_lines $lef_file] {
  if { [regexp {^  OBS} $line] } {
    set in_obstructions 1
  } elseif { $in_obstructions && [regexp {^  END} $line] } {
    set in_obstructions 0
    set skip 0
  } elseif { $in_obstructions && [regexp {^\s+LAYER (\S+) ;} $line -> layer] } {
    set skip [expr { $layer in $open_layers }]
    if { $skip } {
      if { ![dict exists $exact_shapes $layer] } {
        error "the exact abstract has no obstruction on $layer"
      }
      lappend output $line {*}[dict get $exact_shapes $layer]
      puts "box abstract: $layer has [llength [dict get $exact_shapes $layer]] shapes"
      continue
    }
  }
  if { !$skip } {
    lappend output $line
  }
}

set channel [open $lef_file w]
puts -nonewline $channel [join $output \n]
close $channel
file delete $exact_file
