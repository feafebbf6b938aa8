rtl/regs/ppn_regs_route_check.sv
rtl/regs/ppn_regs_commit.sv
rtl/regs/ppn_regs_counters.sv
rtl/regs/ppn_regs.sv
