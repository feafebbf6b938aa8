rtl/sched/ppn_sched_ram.sv
rtl/sched/ppn_sched_ctl.sv
rtl/sched/ppn_sched_tx.sv
rtl/sched/ppn_sched_branch.sv
rtl/sched/ppn_sched.sv
