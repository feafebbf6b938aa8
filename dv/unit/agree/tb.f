dv/unit/agree/tb_agree.sv
