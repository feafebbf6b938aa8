dv/unit/crc/tb_crc.sv
