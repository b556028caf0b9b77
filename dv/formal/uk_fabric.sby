[tasks]
bmc
order
reach

[options]
bmc: mode bmc
bmc: depth 7
order: mode bmc
order: depth 8
reach: mode cover
reach: depth 8

[engines]
bmc: abc bmc3
order: abc bmc3
reach: smtbmc yices

[script]
bmc: read_slang -DUK_NUM_PORTS=8 --top uk_fabric_formal uk_pkg.sv uk_fifo.sv uk_rr_arb.sv uk_box_in.sv uk_box_out.sv uk_box.sv uk_fabric_switch.sv uk_fabric_status.sv uk_fabric_report.sv uk_fabric.sv uk_fabric_formal.sv
order: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 -G CheckLinks=0 --top uk_fabric_formal uk_pkg.sv uk_fifo.sv uk_rr_arb.sv uk_box_in.sv uk_box_out.sv uk_box.sv uk_fabric_switch.sv uk_fabric_status.sv uk_fabric_report.sv uk_fabric.sv uk_fabric_formal.sv
reach: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 --top uk_fabric_formal uk_pkg.sv uk_fifo.sv uk_rr_arb.sv uk_box_in.sv uk_box_out.sv uk_box.sv uk_fabric_switch.sv uk_fabric_status.sv uk_fabric_report.sv uk_fabric.sv uk_fabric_formal.sv
prep -top uk_fabric_formal

[files]
../../rtl/uk_pkg.sv
../../rtl/uk_fifo.sv
../../rtl/uk_rr_arb.sv
../../rtl/uk_box_in.sv
../../rtl/uk_box_out.sv
../../rtl/uk_box.sv
../../rtl/uk_fabric_switch.sv
../../rtl/uk_fabric_status.sv
../../rtl/uk_fabric_report.sv
../../rtl/uk_fabric.sv
uk_fabric_formal.sv
