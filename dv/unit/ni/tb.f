dv/unit/ni/tb_ni.sv
