dv/unit/sched/tb_sched.sv
