+incdir+rtl/include
+incdir+dv/model
+incdir+dv/unit/walker
rtl/walk/dz_pte_check.v
rtl/walk/dz_walk_cache.v
rtl/walk/dz_walk_context.v
rtl/walk/dz_walk_gpa_record.v
rtl/walk/dz_walk_result.v
rtl/walk/dz_walk_step.v
rtl/walk/dz_walk_lookup.v
rtl/walk/dz_walker.v
dv/model/dz_tb_mem_pkg.sv
dv/model/dz_ref_pkg.sv
dv/checkers/dz_walker_chk.sv
dv/checkers/dz_walk_cache_chk.sv
dv/checkers/dz_walk_lookup_chk.sv
dv/unit/walker/tb_walker.sv
