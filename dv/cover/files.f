+incdir+dv/cover
dv/cover/coverage.vlt
dv/cover/dz_walker_cov.sv
dv/cover/dz_walk_step_cov.sv
dv/cover/dz_mshr_cov.sv
dv/cover/dz_shootdown_cov.sv
dv/cover/dz_sweep_cov.sv
dv/cover/dz_l1_tlb_cov.sv
dv/cover/dz_sp_array_cov.sv
dv/cover/dz_l2_pipe_cov.sv
