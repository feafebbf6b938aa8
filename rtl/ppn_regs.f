rtl/regs/ppn_regs_pkg.sv
rtl/regs/ppn_regs_route_check.sv
rtl/regs/ppn_regs_commit.sv
rtl/regs/ppn_regs_counters.sv
rtl/regs/ppn_regs_fault_log.sv
rtl/regs/ppn_regs_mgr.sv
rtl/regs/ppn_regs_scrub.sv
rtl/regs/ppn_regs.sv
