-f rtl/dz_top.f
-y rtl/core
-y rtl/ctrl
-y rtl/fence
-y rtl/lib
-y rtl/net
-y rtl/slice
-y rtl/walk
dv/model/dz_tb_mem_pkg.sv
dv/model/dz_ref_pkg.sv
dv/bfm/dz_bfm_pkg.sv
dv/bfm/dz_core_bfm.sv
dv/bfm/dz_axi_mem_bfm.sv
dv/bfm/dz_pte_agent.sv
dv/bfm/dz_apb_bfm.sv
dv/model/dz_scoreboard.sv
dv/tb/dz_probe_pkg.sv
dv/tb/dz_sweep_probe.sv
dv/tb/dz_live_probe_pkg.sv
dv/tb/dz_l1_probe.sv
dv/tb/dz_mshr_probe.sv
dv/tb/dz_walk_probe.sv
dv/tb/dz_shootdown_probe.sv
dv/tb/dz_hit_probe_pkg.sv
dv/tb/dz_hit_l1_probe.sv
dv/tb/dz_hit_slice_probe.sv
dv/tb/tb_top.sv
dv/checkers/dz_ctrl_chk.sv
dv/checkers/dz_fence_hub_chk.sv
dv/checkers/dz_l1_tlb_chk.sv
dv/checkers/dz_l1_tlb_prop_chk.sv
dv/checkers/dz_l2_fence_queue_chk.sv
dv/checkers/dz_l2_pipe_chk.sv
dv/checkers/dz_l2_probe_chk.sv
dv/checkers/dz_l2_slice_prop_chk.sv
dv/checkers/dz_mem_port_chk.sv
dv/checkers/dz_mshr_chk.sv
dv/checkers/dz_req_net_chk.sv
dv/checkers/dz_shootdown_chk.sv
dv/checkers/dz_sp_array_chk.sv
dv/checkers/dz_sweep_chk.sv
dv/checkers/dz_walk_cache_chk.sv
dv/checkers/dz_walk_lookup_chk.sv
dv/checkers/dz_walker_chk.sv
