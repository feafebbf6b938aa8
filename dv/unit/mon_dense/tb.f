+incdir+dv/unit/common
dv/unit/mon/tb_mon.sv
dv/unit/mon_dense/tb_mon_dense.sv
