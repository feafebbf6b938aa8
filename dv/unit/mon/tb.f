dv/unit/mon/tb_mon.sv
