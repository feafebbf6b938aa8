dv/unit/recover/tb_recover.sv
