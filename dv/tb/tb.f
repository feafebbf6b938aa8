+incdir+dv/tb
dv/tb/ppn_tb_regs_pkg.sv
dv/tb/ppn_model_dpi_pkg.sv
dv/tb/tb_axi_if.sv
dv/tb/tb_apb_if.sv
dv/tb/ppn_tb_pkg.sv
dv/tb/tb_clkctl.sv
dv/tb/tb_top.sv
dv/tb/tb_cover.sv
