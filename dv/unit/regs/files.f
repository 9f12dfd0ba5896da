dv/unit/regs/regs_check.cpp
dv/unit/regs/tb_regs.sv
