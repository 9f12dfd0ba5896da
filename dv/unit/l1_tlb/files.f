+incdir+rtl/include
+incdir+dv/unit/l1_tlb
+incdir+dv/checkers
rtl/core/dz_l1_array.v
rtl/core/dz_l1_slot_fence.v
rtl/core/dz_l1_slots.v
rtl/core/dz_l1_tlb.v
dv/checkers/dz_l1_tlb_chk.sv
dv/checkers/dz_l1_tlb_prop_chk.sv
dv/unit/l1_tlb/l1_tlb_ref_pkg.sv
dv/unit/l1_tlb/l1_tlb_bench.sv
dv/unit/l1_tlb/tb_l1_tlb.sv
