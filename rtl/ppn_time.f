rtl/time/ppn_time.sv
