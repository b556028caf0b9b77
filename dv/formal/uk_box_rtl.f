uk_pkg.sv
uk_fifo.sv
uk_rr_arb.sv
uk_box_in.sv
uk_box_out.sv
uk_box.sv
