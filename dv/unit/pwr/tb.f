dv/unit/pwr/tb_pwr.sv
