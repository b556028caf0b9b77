uk_fabric_switch.sv
uk_fabric_status.sv
uk_fabric_report.sv
uk_fabric.sv
