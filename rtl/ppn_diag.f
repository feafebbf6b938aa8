rtl/diag/ppn_diag_pkg.sv
rtl/diag/ppn_diag_intake.sv
rtl/diag/ppn_diag_count.sv
rtl/diag/ppn_diag_eval.sv
rtl/diag/ppn_diag.sv
