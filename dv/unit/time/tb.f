dv/unit/time/tb_time.sv
