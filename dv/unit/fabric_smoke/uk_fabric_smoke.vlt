`verilator_config

// Link forced by the injection tests
forceable -module "uk_fabric" -var "link_flit"
