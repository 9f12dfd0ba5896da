[tasks]
bmc
late
keeps
clears
range

[options]
mode bmc
bmc: depth 27
late: depth 36
keeps: depth 36
clears: depth 38
range: depth 38

[engines]
abc bmc3

[script]
bmc: read_slang -D FORMAL -I . dz_l2_slice.v dz_l2_pipe.v dz_l2_compare.v dz_l2_fence_queue.v dz_l2_fence_op.v dz_l2_issue.v dz_l2_lookup.v dz_l2_miss.v dz_l2_way.v dz_l2_pack.v dz_l2_perm.v dz_l2_respond.v dz_l2_valid.v dz_sp_array.v dz_mshr.v dz_fence_history.v dz_sweep.v dz_walker.v dz_walk_step.v dz_walk_lookup.v dz_pte_check.v dz_walk_cache.v dz_walk_context.v dz_walk_gpa_record.v dz_walk_result.v dz_mem_port.v dz_ram_sp.v dz_l2_slice_fv.sv --top dz_l2_slice_fv -G CHECK=3 -G SET_BITS=1 -G LEVELS=3 -G SVADU=0 -G SVNAPOT=0 -G PARITY=0
late: read_slang -D FORMAL -I . dz_l2_slice.v dz_l2_pipe.v dz_l2_compare.v dz_l2_fence_queue.v dz_l2_fence_op.v dz_l2_issue.v dz_l2_lookup.v dz_l2_miss.v dz_l2_way.v dz_l2_pack.v dz_l2_perm.v dz_l2_respond.v dz_l2_valid.v dz_sp_array.v dz_mshr.v dz_fence_history.v dz_sweep.v dz_walker.v dz_walk_step.v dz_walk_lookup.v dz_pte_check.v dz_walk_cache.v dz_walk_context.v dz_walk_gpa_record.v dz_walk_result.v dz_mem_port.v dz_ram_sp.v dz_l2_slice_fv.sv --top dz_l2_slice_fv -G CHECK=3 -G SET_BITS=1 -G LEVELS=3 -G SVADU=0 -G SVNAPOT=0 -G PARITY=0 -G LATE=1
keeps: read_slang -D FORMAL -I . dz_l2_slice.v dz_l2_pipe.v dz_l2_compare.v dz_l2_fence_queue.v dz_l2_fence_op.v dz_l2_issue.v dz_l2_lookup.v dz_l2_miss.v dz_l2_way.v dz_l2_pack.v dz_l2_perm.v dz_l2_respond.v dz_l2_valid.v dz_sp_array.v dz_mshr.v dz_fence_history.v dz_sweep.v dz_walker.v dz_walk_step.v dz_walk_lookup.v dz_pte_check.v dz_walk_cache.v dz_walk_context.v dz_walk_gpa_record.v dz_walk_result.v dz_mem_port.v dz_ram_sp.v dz_l2_slice_fv.sv --top dz_l2_slice_fv -G CHECK=3 -G SET_BITS=1 -G LEVELS=3 -G SVADU=0 -G SVNAPOT=0 -G PARITY=0 -G REACH=1
clears: read_slang -D FORMAL -I . dz_l2_slice.v dz_l2_pipe.v dz_l2_compare.v dz_l2_fence_queue.v dz_l2_fence_op.v dz_l2_issue.v dz_l2_lookup.v dz_l2_miss.v dz_l2_way.v dz_l2_pack.v dz_l2_perm.v dz_l2_respond.v dz_l2_valid.v dz_sp_array.v dz_mshr.v dz_fence_history.v dz_sweep.v dz_walker.v dz_walk_step.v dz_walk_lookup.v dz_pte_check.v dz_walk_cache.v dz_walk_context.v dz_walk_gpa_record.v dz_walk_result.v dz_mem_port.v dz_ram_sp.v dz_l2_slice_fv.sv --top dz_l2_slice_fv -G CHECK=3 -G SET_BITS=1 -G LEVELS=3 -G SVADU=0 -G SVNAPOT=0 -G PARITY=0 -G REACH=2
range: read_slang -D FORMAL -I . dz_l2_slice.v dz_l2_pipe.v dz_l2_compare.v dz_l2_fence_queue.v dz_l2_fence_op.v dz_l2_issue.v dz_l2_lookup.v dz_l2_miss.v dz_l2_way.v dz_l2_pack.v dz_l2_perm.v dz_l2_respond.v dz_l2_valid.v dz_sp_array.v dz_mshr.v dz_fence_history.v dz_sweep.v dz_walker.v dz_walk_step.v dz_walk_lookup.v dz_pte_check.v dz_walk_cache.v dz_walk_context.v dz_walk_gpa_record.v dz_walk_result.v dz_mem_port.v dz_ram_sp.v dz_l2_slice_fv.sv --top dz_l2_slice_fv -G CHECK=3 -G SET_BITS=1 -G LEVELS=3 -G SVADU=0 -G SVNAPOT=0 -G PARITY=0 -G REACH=3
prep -top dz_l2_slice_fv
memory_map
opt -fast
flatten
# Start registers without reset at zero so that flops fed only by the
# narrowed-away input bits fold to constants, then free the rest again.
setundef -init -zero
opt_dff
opt -full
opt_dff
opt_clean
setattr -unset init w:* w:rst %d
# Map the shift and select cells that leave undefined bits, and free those bits, because the
# AIGER writer takes no undefined constants.
techmap t:$shiftx t:$bmux t:$bwmux t:$demux t:$shift
opt -fast
setundef -anyseq
stat

[files]
../../../rtl/slice/dz_l2_slice.v
../../../rtl/slice/dz_l2_pipe.v
../../../rtl/slice/dz_l2_compare.v
../../../rtl/slice/dz_l2_fence_queue.v
../../../rtl/slice/dz_l2_fence_op.v
../../../rtl/slice/dz_l2_issue.v
../../../rtl/slice/dz_l2_lookup.v
../../../rtl/slice/dz_l2_miss.v
../../../rtl/slice/dz_l2_way.v
../../../rtl/slice/dz_l2_pack.v
../../../rtl/slice/dz_l2_perm.v
../../../rtl/slice/dz_l2_respond.v
../../../rtl/slice/dz_l2_valid.v
../../../rtl/slice/dz_sp_array.v
../../../rtl/slice/dz_mshr.v
../../../rtl/slice/dz_fence_history.v
../../../rtl/slice/dz_sweep.v
../../../rtl/walk/dz_walker.v
../../../rtl/walk/dz_walk_step.v
../../../rtl/walk/dz_walk_lookup.v
../../../rtl/walk/dz_pte_check.v
../../../rtl/walk/dz_walk_cache.v
../../../rtl/walk/dz_walk_context.v
../../../rtl/walk/dz_walk_gpa_record.v
../../../rtl/walk/dz_walk_result.v
../../../rtl/walk/dz_mem_port.v
../../../rtl/lib/dz_ram_sp.v
../../../rtl/include/dz_defs.vh
../../../rtl/include/dz_func.vh
../../checkers/dz_fence_cover.svh
dz_l2_slice_fv.sv
