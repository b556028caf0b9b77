[tasks]
links
switch
bmc
order
reach
path
pathreach
bmcdeep
orderdeep
pathdeep
pathsame
heads
pairorder

[options]
links: mode prove
links: depth 4
switch: mode cover
switch: depth 10
bmc: mode bmc
bmc: depth 7
order: mode bmc
order: depth 8
reach: mode cover
reach: depth 8
path: mode bmc
path: depth 13
pathreach: mode cover
pathreach: depth 15
pathreach: vcd off
bmcdeep: mode bmc
bmcdeep: depth 12
orderdeep: mode bmc
orderdeep: depth 12
pathdeep: mode bmc
pathdeep: depth 16
pathsame: mode bmc
pathsame: depth 16
heads: mode prove
heads: depth 4
pairorder: mode prove
pairorder: depth 4

[engines]
links: smtbmc yices
switch: smtbmc yices
bmc: abc bmc3
order: abc bmc3
reach: smtbmc yices
path: abc bmc3
pathreach: smtbmc boolector
bmcdeep: abc bmc3
orderdeep: abc bmc3
pathdeep: abc bmc3
pathsame: abc bmc3
heads: smtbmc yices
pairorder: smtbmc yices

# Tasks links, switch, heads and pairorder replace every box by uk_box_abstract.sv, whose
# outputs are free black boxes (uk_free) cut to free values and bound by the box contract
# and its watched-head rule.
[script]
links: read_slang -DUK_NUM_PORTS=8 -G CheckPair=0 -G FreeSwitch=1 --top uk_fabric_formal --blackboxed-module uk_free uk_pkg.sv -f uk_fabric_rtl.f uk_free.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_abstract.sv uk_fabric_formal.sv
switch: read_slang -DUK_NUM_PORTS=8 -G CheckPair=0 -G FreeSwitch=1 --top uk_fabric_formal --blackboxed-module uk_free uk_pkg.sv -f uk_fabric_rtl.f uk_free.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_abstract.sv uk_fabric_formal.sv
heads: read_slang -DUK_NUM_PORTS=8 -DUK_WATCH_HEADS -G CheckPair=0 -G FreeSwitch=1 -G CheckHeads=1 --top uk_fabric_formal --blackboxed-module uk_free uk_pkg.sv -f uk_fabric_rtl.f uk_free.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_abstract.sv uk_fabric_formal.sv
pairorder: read_slang -DUK_NUM_PORTS=8 -DUK_WATCH_HEADS -G CheckPair=0 -G FreeSwitch=1 -G CheckHeads=1 -G CheckHeadOrder=1 --top uk_fabric_formal --blackboxed-module uk_free uk_pkg.sv -f uk_fabric_rtl.f uk_free.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_abstract.sv uk_fabric_formal.sv
links: cutpoint -blackbox
heads: cutpoint -blackbox
pairorder: cutpoint -blackbox
switch: cutpoint -blackbox
bmc: read_slang -DUK_NUM_PORTS=8 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
order: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 -G CheckLinks=0 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
reach: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
path: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 -G SinglePath=1 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
pathreach: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 -G SinglePath=1 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
bmcdeep: read_slang -DUK_NUM_PORTS=8 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
orderdeep: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 -G CheckLinks=0 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
pathdeep: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 -G SinglePath=1 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
pathsame: read_slang -DUK_NUM_PORTS=8 -G FreeDeadMarks=0 -G SinglePath=1 -G OrderSamePath=1 --top uk_fabric_formal -f uk_box_rtl.f -f uk_fabric_rtl.f uk_fabric_formal.sv
prep -top uk_fabric_formal

[files]
uk_box_rtl.f
uk_fabric_rtl.f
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
uk_free.sv
uk_box_contract.sv
uk_box_watch_contract.sv
uk_box_abstract.sv
uk_fabric_formal.sv
