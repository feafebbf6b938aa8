+incdir+dv/unit/common
dv/unit/mon/tb_mon.sv
