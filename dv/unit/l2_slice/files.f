+incdir+rtl/include
+incdir+dv/unit/l2_slice
rtl/slice/dz_l2_slice.v
rtl/slice/dz_l2_pipe.v
rtl/slice/dz_l2_compare.v
rtl/slice/dz_l2_fence_queue.v
rtl/slice/dz_l2_fence_op.v
rtl/slice/dz_l2_issue.v
rtl/slice/dz_l2_lookup.v
rtl/slice/dz_l2_miss.v
rtl/slice/dz_l2_way.v
rtl/slice/dz_l2_pack.v
rtl/slice/dz_l2_perm.v
rtl/slice/dz_l2_respond.v
rtl/slice/dz_l2_valid.v
rtl/slice/dz_sp_array.v
rtl/slice/dz_mshr.v
rtl/slice/dz_fence_history.v
rtl/slice/dz_sweep.v
rtl/walk/dz_walker.v
rtl/walk/dz_walk_step.v
rtl/walk/dz_walk_lookup.v
rtl/walk/dz_pte_check.v
rtl/walk/dz_walk_cache.v
rtl/walk/dz_walk_context.v
rtl/walk/dz_walk_gpa_record.v
rtl/walk/dz_walk_result.v
rtl/walk/dz_mem_port.v
rtl/lib/dz_ram_sp.v
dv/model/dz_tb_mem_pkg.sv
dv/model/dz_ref_pkg.sv
dv/bfm/dz_bfm_pkg.sv
dv/bfm/dz_axi_mem_bfm.sv
dv/checkers/dz_l2_pipe_chk.sv
dv/checkers/dz_l2_probe_chk.sv
dv/checkers/dz_l2_fence_queue_chk.sv
dv/checkers/dz_sp_array_chk.sv
dv/checkers/dz_mshr_chk.sv
dv/checkers/dz_l2_slice_prop_chk.sv
dv/unit/l2_slice/tb_l2_slice.sv
