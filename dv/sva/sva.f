# bound checkers, simulation only
dv/sva/uk_box_chk.sv
dv/sva/uk_ni_rx_chk.sv
dv/sva/uk_ni_tx_chk.sv
dv/sva/uk_csr_chk.sv
dv/sva/uk_fault_mgr_chk.sv
dv/sva/uk_part_ctl_chk.sv
dv/sva/uk_fabric_chk.sv
dv/sva/uk_box_watch.sv
dv/formal/uk_box_contract.sv
dv/formal/uk_box_watch_contract.sv
dv/sva/uk_box_inv_chk.sv
dv/sva/uk_box_watch_chk.sv
dv/sva/uk_fabric_inv_chk.sv
# coverage start and cover points of the test plan
dv/sva/uk_cov_start.sv
dv/sva/uk_min_cov.sv
dv/sva/uk_fabric_cov.sv
dv/sva/uk_fault_mgr_cov.sv
dv/sva/uk_ni_tx_cov.sv
dv/sva/uk_box_cov.sv
