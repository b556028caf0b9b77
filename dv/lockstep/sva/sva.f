# bound checkers, simulation only
dv/lockstep/sva/uk_ls_csr_chk.sv
