[tasks]
credits
delivery
reach

[options]
credits: mode prove
delivery: mode prove
delivery: depth 5
reach: mode cover
reach: depth 11

[engines]
credits: abc pdr
delivery: smtbmc yices
reach: smtbmc yices

[script]
credits: read_slang -DUK_NUM_PORTS=8 -G CheckDelivery=0 -G CheckShadow=0 --top uk_box_formal uk_pkg.sv uk_fifo.sv uk_rr_arb.sv uk_box_in.sv uk_box_out.sv uk_box.sv uk_box_watch.sv uk_box_formal.sv
delivery: read_slang -DUK_NUM_PORTS=8 -G CheckCredits=0 --top uk_box_formal uk_pkg.sv uk_fifo.sv uk_rr_arb.sv uk_box_in.sv uk_box_out.sv uk_box.sv uk_box_watch.sv uk_box_formal.sv
reach: read_slang -DUK_NUM_PORTS=8 -G CheckCredits=0 -G CheckShadow=0 --top uk_box_formal uk_pkg.sv uk_fifo.sv uk_rr_arb.sv uk_box_in.sv uk_box_out.sv uk_box.sv uk_box_watch.sv uk_box_formal.sv
prep -top uk_box_formal

[files]
../../rtl/uk_pkg.sv
../../rtl/uk_fifo.sv
../../rtl/uk_rr_arb.sv
../../rtl/uk_box_in.sv
../../rtl/uk_box_out.sv
../../rtl/uk_box.sv
../sva/uk_box_watch.sv
uk_box_formal.sv
