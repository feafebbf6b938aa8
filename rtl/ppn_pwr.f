rtl/pwr/ppn_pwr.sv
