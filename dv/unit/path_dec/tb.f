+incdir+dv/unit/common
dv/unit/path_dec/tb_path_dec.sv
