# Parameters are dropped from black-boxed instances, because the Verilog reader
# of OpenROAD does not accept a parameter list on an instance.
foreach module [env_var_or_empty SYNTH_BLACKBOXES] {
  set cells [tee -q -s result.string dump t:$module]
  set names {}
  foreach {line name} [regexp -all -inline -line {^\s*parameter \\(\S+) } $cells] {
    lappend names $name
  }
  foreach name [lsort -unique $names] {
    setparam -unset $name t:$module
  }
}

# The fabric's link taps keep their names, so that a test of the gate netlist forces a
# link where the RTL tests do.
setattr -set keep 1 w:*.tap_flit w:*.tap_rsp
