# MACRO INPUT HOLD
# The hold time of the buffer macros' inputs grows with the slew at the pin, and routing
# raised that slew above the estimate of global routing, so two address pins that met
# the flow's 0.2 ns margin there missed hold by 0.07 ns after routing. Before global
# routing, the macros' inputs alone are repaired to a 0.5 ns margin, and the new
# buffers are legalized. Every other endpoint keeps the flow's margin.
set macro_hold_margin_ns 0.5

estimate_parasitics -placement
set_propagated_clock [all_clocks]

set macro_pins {}
foreach cell [get_cells -hierarchical -filter "ref_name =~ RM_IHPSG13_*" *] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if { ![string match *_CLK [get_property $pin lib_pin_name]] } {
      lappend macro_pins $pin
    }
  }
}
if { [llength $macro_pins] == 0 } {
  error "no macro input pins found"
}

# Pins are repaired one at a time, with setup kept at a 0 ns margin.
foreach pin $macro_pins {
  rsz::repair_hold_pin $pin 0.0 [expr { $macro_hold_margin_ns * 1e-9 }] 0 20.0 10
}
puts "macro hold: [llength $macro_pins] macro input pins repaired to $macro_hold_margin_ns ns"
detailed_placement
