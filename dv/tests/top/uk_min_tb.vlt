`verilator_config

// Repeated units, each verilated and compiled once
hier_block -module "uk_box"
hier_block -module "uk_ni_tx"
hier_block -module "uk_ni_rx"

// Top-level ports, driven and read as whole vectors
public_flat_rw -module "uk_min" -var "*"

// Fabric links (g_tap[level].g_link[link]), forced by the fault tests
public_flat_rw -module "uk_fabric" -var "tap_flit"
public_flat_rw -module "uk_fabric" -var "tap_rsp"
forceable -module "uk_fabric" -var "tap_flit"
forceable -module "uk_fabric" -var "tap_rsp"

// Conservation check switch, and the links that a test forces
public_flat_rw -module "uk_fabric_chk" -var "credit_check_enable"
public_flat_rw -module "uk_fabric_chk" -var "forced_flit"
public_flat_rw -module "uk_fabric_chk" -var "forced_rsp"
public_flat_rd -module "uk_fabric_chk" -var "link_unsettled"
public_flat_rd -module "uk_fabric_chk" -var "inject_unsettled"
