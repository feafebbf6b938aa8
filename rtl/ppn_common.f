rtl/common/ppn_pkg.sv
rtl/common/ppn_sync.sv
rtl/common/ppn_rst_sync.sv
rtl/common/ppn_rst_level.sv
rtl/common/ppn_ram_sp.sv
rtl/common/ppn_ram_1r1w.sv
rtl/common/ppn_fifo.sv
rtl/common/ppn_afifo.sv
rtl/common/ppn_secded_enc.sv
rtl/common/ppn_secded_dec.sv
rtl/common/ppn_crc32.sv
rtl/common/ppn_path_dec.sv
