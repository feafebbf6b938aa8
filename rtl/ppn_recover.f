rtl/diag/ppn_diag_pkg.sv
rtl/recover/ppn_recover.sv
