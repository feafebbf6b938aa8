dv/unit/regs/tb_regs.sv
