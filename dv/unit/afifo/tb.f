dv/unit/afifo/tb_afifo.sv
