rtl/fence/dz_fence_hub.v
rtl/fence/dz_fence_tree.v
rtl/fence/dz_shootdown.v
dv/checkers/dz_fence_hub_chk.sv
dv/checkers/dz_shootdown_chk.sv
dv/unit/shootdown/tb_shootdown.sv
