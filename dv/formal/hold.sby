[tasks]
prove

[options]
timeout 600
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -DFORMAL -DSYNTHESIS rtl/common/ppn_pkg.sv rtl/common/ppn_fifo.sv dv/formal/free/ppn_ram_sp.sv rtl/ni/ppn_ni_pkg.sv rtl/ni/ppn_ni_txbuf.sv rtl/ni/ppn_ni_exec.sv dv/formal/ppn_formal_hold.sv --top ppn_formal_hold
prep -top ppn_formal_hold

[files]
rtl rtl
dv/formal/ppn_formal_hold.sv dv/formal/ppn_formal_hold.sv
dv/formal/free/ppn_ram_sp.sv dv/formal/free/ppn_ram_sp.sv
