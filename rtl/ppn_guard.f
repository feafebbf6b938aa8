rtl/guard/ppn_guard_walk.sv
rtl/guard/ppn_guard.sv
