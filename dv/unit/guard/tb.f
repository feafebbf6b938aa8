dv/unit/guard/tb_guard.sv
