rtl/ni/ppn_ni_pkg.sv
rtl/ni/ppn_ni_beq.sv
rtl/ni/ppn_ni_txbuf.sv
rtl/ni/ppn_ni_rxbuf.sv
rtl/ni/ppn_ni_inject.sv
rtl/ni/ppn_ni_eject.sv
rtl/ni/ppn_ni_exec.sv
rtl/ni/ppn_ni_axi.sv
rtl/ni/ppn_ni.sv
