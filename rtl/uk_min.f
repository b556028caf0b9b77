rtl/uk_pkg.sv
rtl/uk_ni_tx_pkg.sv
rtl/uk_csr_pkg.sv
rtl/uk_reset_sync.sv
rtl/uk_fifo.sv
rtl/uk_rr_arb.sv
rtl/uk_ram_2p.sv
rtl/uk_box_in.sv
rtl/uk_box_out.sv
rtl/uk_box.sv
rtl/uk_fabric_switch.sv
rtl/uk_fabric_status.sv
rtl/uk_fabric_report.sv
rtl/uk_fabric.sv
rtl/uk_ni_tx_path.sv
rtl/uk_ni_tx_purge.sv
rtl/uk_ni_tx_ingress.sv
rtl/uk_ni_tx_slots.sv
rtl/uk_ni_tx_buffer.sv
rtl/uk_ni_tx_send.sv
rtl/uk_ni_tx_link.sv
rtl/uk_ni_tx_mcast.sv
rtl/uk_ni_tx.sv
rtl/uk_ni_rx.sv
rtl/uk_fault_mgr_count.sv
rtl/uk_fault_mgr_pick.sv
rtl/uk_fault_mgr_table.sv
rtl/uk_fault_mgr_criterion.sv
rtl/uk_fault_mgr_update.sv
rtl/uk_fault_mgr.sv
rtl/uk_fault_pipe.sv
rtl/uk_part_ctl_token.sv
rtl/uk_part_ctl.sv
rtl/uk_csr_event_record.sv
rtl/uk_csr_port_status.sv
rtl/uk_csr_decode.sv
rtl/uk_csr.sv
rtl/uk_min.sv
