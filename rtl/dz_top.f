+incdir+rtl/include
rtl/lib/dz_ram_sp.v
rtl/core/dz_l1_array.v
rtl/core/dz_l1_slot_fence.v
rtl/core/dz_l1_slots.v
rtl/core/dz_l1_tlb.v
rtl/ctrl/dz_apb_regs.v
rtl/ctrl/dz_ctrl.v
rtl/ctrl/dz_drain.v
rtl/ctrl/dz_event_counter.v
rtl/fence/dz_fence_hub.v
rtl/fence/dz_fence_tree.v
rtl/fence/dz_shootdown.v
rtl/net/dz_age_matrix.v
rtl/net/dz_req_net.v
rtl/net/dz_req_net_slice.v
rtl/slice/dz_l2_fence_queue.v
rtl/slice/dz_l2_fence_op.v
rtl/slice/dz_l2_issue.v
rtl/slice/dz_l2_lookup.v
rtl/slice/dz_l2_miss.v
rtl/slice/dz_l2_pack.v
rtl/slice/dz_l2_perm.v
rtl/slice/dz_l2_respond.v
rtl/slice/dz_l2_valid.v
rtl/slice/dz_l2_pipe.v
rtl/slice/dz_l2_compare.v
rtl/slice/dz_l2_slice.v
rtl/slice/dz_l2_way.v
rtl/slice/dz_mshr.v
rtl/slice/dz_fence_history.v
rtl/slice/dz_sp_array.v
rtl/slice/dz_sweep.v
rtl/walk/dz_mem_port.v
rtl/walk/dz_pte_check.v
rtl/walk/dz_walk_cache.v
rtl/walk/dz_walk_context.v
rtl/walk/dz_walk_gpa_record.v
rtl/walk/dz_walk_result.v
rtl/walk/dz_walk_lookup.v
rtl/walk/dz_walk_step.v
rtl/walk/dz_walker.v
rtl/dz_top.v
