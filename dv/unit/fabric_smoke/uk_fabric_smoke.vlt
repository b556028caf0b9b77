`verilator_config

// Boxes, verilated and compiled once
hier_block -module "uk_box"

// Ports and links read by the tests
public_flat_rw -module "uk_fabric" -var "*"

// Link forced by the injection tests
forceable -module "uk_fabric" -var "tap_flit"
