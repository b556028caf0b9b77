# bound checkers, simulation only
dv/lockstep/sva/uk_ls_fifo_chk.sv
dv/lockstep/sva/uk_ls_ingress_chk.sv
dv/lockstep/sva/uk_ls_vote_chk.sv
dv/lockstep/sva/uk_ls_epoch_chk.sv
dv/lockstep/sva/uk_ls_recovery_chk.sv
dv/lockstep/sva/uk_ls_egress_chk.sv
dv/lockstep/sva/uk_ls_csr_chk.sv
dv/lockstep/sva/uk_lockstep_chk.sv
