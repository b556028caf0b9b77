rtl/lockstep/uk_ls_pkg.sv
rtl/uk_reset_sync.sv
rtl/lockstep/uk_ls_ram.sv
rtl/lockstep/uk_ls_fifo.sv
rtl/lockstep/uk_ls_ingress.sv
rtl/lockstep/uk_ls_vote.sv
rtl/lockstep/uk_ls_epoch.sv
rtl/lockstep/uk_ls_egress.sv
rtl/lockstep/uk_ls_recovery.sv
rtl/lockstep/uk_ls_csr.sv
rtl/lockstep/uk_lockstep.sv
