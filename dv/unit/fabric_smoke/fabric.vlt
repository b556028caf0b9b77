`verilator_config

hier_block -module "uk_box"
