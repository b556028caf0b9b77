[tasks]
credits
delivery
contract
watch
reach

[options]
credits: mode prove
delivery: mode prove
delivery: depth 5
contract: mode prove
contract: depth 5
watch: mode prove
watch: depth 5
reach: mode cover
reach: depth 11

[engines]
credits: abc pdr
delivery: smtbmc yices
contract: smtbmc yices
watch: smtbmc yices
reach: smtbmc yices

[script]
credits: read_slang -DUK_NUM_PORTS=8 -G CheckDelivery=0 -G CheckShadow=0 -G CheckContract=0 --top uk_box_formal -f uk_box_rtl.f uk_box_watch.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_formal.sv
delivery: read_slang -DUK_NUM_PORTS=8 -G CheckCredits=0 -G CheckContract=0 --top uk_box_formal -f uk_box_rtl.f uk_box_watch.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_formal.sv
contract: read_slang -DUK_NUM_PORTS=8 -G CheckCredits=0 -G CheckDelivery=0 -G FreeInputs=1 --top uk_box_formal -f uk_box_rtl.f uk_box_watch.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_formal.sv
watch: read_slang -DUK_NUM_PORTS=8 -G CheckCredits=0 -G CheckDelivery=0 -G CheckShadow=0 -G CheckContract=0 -G CheckWatch=1 -G FreeInputs=1 --top uk_box_formal -f uk_box_rtl.f uk_box_watch.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_formal.sv
reach: read_slang -DUK_NUM_PORTS=8 -G CheckCredits=0 -G CheckShadow=0 -G CheckContract=0 --top uk_box_formal -f uk_box_rtl.f uk_box_watch.sv uk_box_contract.sv uk_box_watch_contract.sv uk_box_formal.sv
prep -top uk_box_formal

[files]
uk_box_rtl.f
../../rtl/uk_pkg.sv
../../rtl/uk_fifo.sv
../../rtl/uk_rr_arb.sv
../../rtl/uk_box_in.sv
../../rtl/uk_box_out.sv
../../rtl/uk_box.sv
../sva/uk_box_watch.sv
uk_box_contract.sv
uk_box_watch_contract.sv
uk_box_formal.sv
