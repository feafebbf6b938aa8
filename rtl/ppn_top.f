rtl/router/ppn_router_arb.sv
rtl/router/ppn_router_input.sv
rtl/router/ppn_router_alloc.sv
rtl/router/ppn_router_output.sv
rtl/router/ppn_router.sv
rtl/ni/ppn_ni_pkg.sv
rtl/ni/ppn_ni_beq.sv
rtl/ni/ppn_ni_txbuf.sv
rtl/ni/ppn_ni_rxbuf.sv
rtl/ni/ppn_ni_inject.sv
rtl/ni/ppn_ni_eject.sv
rtl/ni/ppn_ni_exec.sv
rtl/ni/ppn_ni_axi.sv
rtl/ni/ppn_ni.sv
rtl/sched/ppn_sched_ram.sv
rtl/sched/ppn_sched_ctl.sv
rtl/sched/ppn_sched_tx.sv
rtl/sched/ppn_sched_branch.sv
rtl/sched/ppn_sched.sv
rtl/guard/ppn_guard_walk.sv
rtl/guard/ppn_guard.sv
rtl/time/ppn_time.sv
rtl/regs/ppn_regs_pkg.sv
rtl/regs/ppn_regs_route_check.sv
rtl/regs/ppn_regs_commit.sv
rtl/regs/ppn_regs_counters.sv
rtl/regs/ppn_regs_fault_log.sv
rtl/regs/ppn_regs_mgr.sv
rtl/regs/ppn_regs_scrub.sv
rtl/regs/ppn_regs.sv
rtl/mon/ppn_mon_pkg.sv
rtl/mon/ppn_mon_walk.sv
rtl/mon/ppn_mon_table.sv
rtl/mon/ppn_mon_report.sv
rtl/mon/ppn_mon.sv
rtl/agree/ppn_agree_agent.sv
rtl/agree/ppn_agree_mgr.sv
rtl/diag/ppn_diag_pkg.sv
rtl/diag/ppn_diag_intake.sv
rtl/diag/ppn_diag_queue.sv
rtl/diag/ppn_diag_charge.sv
rtl/diag/ppn_diag_counters.sv
rtl/diag/ppn_diag_eval.sv
rtl/diag/ppn_diag.sv
rtl/recover/ppn_recover.sv
rtl/pwr/ppn_pwr.sv
rtl/top/ppn_tile.sv
rtl/top/ppn_top.sv
