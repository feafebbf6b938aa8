rtl/diag/ppn_diag_pkg.sv
rtl/diag/ppn_diag_intake.sv
rtl/diag/ppn_diag_queue.sv
rtl/diag/ppn_diag_charge.sv
rtl/diag/ppn_diag_counters.sv
rtl/diag/ppn_diag_eval.sv
rtl/diag/ppn_diag.sv
