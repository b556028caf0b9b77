# PIN SIDES
# Links enter on the left and leave on the right, in the order of the stages, so the
# box block and the fabric around it keep their link pins on the sides that face the
# neighbouring stage. The fabric's control inputs enter on the left beside the clock,
# and its other pins are placed freely.
set box_role [env_var_or_empty HARDENED_BOX_ROLE]

if { $box_role eq "block" } {
  set_io_pin_constraint -region left:* -pin_names {in_flit_i* in_rsp_o*}
  set_io_pin_constraint -region right:* -pin_names {out_flit_o* out_rsp_i*}
} elseif { $box_role eq "top" } {
  set_io_pin_constraint -region left:* \
    -pin_names {tx_fabric_flit_i* tx_fabric_exchange_i* fabric_tx_* fault_fabric_* part_fabric_*
      csr_fabric_*}
  set_io_pin_constraint -region right:* -pin_names {fabric_rx_flit_o* rx_fabric_rsp_i*}

  # The clock enters at the middle of the left side, so that the clock tree reaches the
  # far corners of this large die with the least latency.
  set die [[ord::get_db_block] getDieArea]
  set middle [expr { [ord::dbu_to_microns [$die yMax]] / 2 }]
  set_io_pin_constraint -region left:[expr { $middle - 20 }]-[expr { $middle + 20 }] \
    -pin_names {clk_i}
}
