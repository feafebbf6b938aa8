dv/unit/secded/tb_secded_lane.sv
dv/unit/secded/tb_secded.sv
