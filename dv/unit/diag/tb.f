dv/unit/diag/tb_diag.sv
