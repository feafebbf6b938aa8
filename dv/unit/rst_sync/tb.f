dv/unit/rst_sync/tb_rst_sync.sv
