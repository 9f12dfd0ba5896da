[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
cover: mode cover
cover: vcd off
cover: depth 12
bmc: depth 12

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -I . dz_l1_array.v dz_l1_slot_fence.v dz_l1_slots.v dz_l1_tlb.v dz_l1_tlb_fv.sv --top dz_l1_tlb_fv -G CHECK=1 -G TAG_W=3
prep -top dz_l1_tlb_fv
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

[files]
../../../rtl/include/dz_defs.vh
../../../rtl/include/dz_func.vh
../../../rtl/core/dz_l1_array.v
../../../rtl/core/dz_l1_slot_fence.v
../../../rtl/core/dz_l1_slots.v
../../../rtl/core/dz_l1_tlb.v
../../checkers/dz_fence_cover.svh
dz_l1_tlb_fv.sv
