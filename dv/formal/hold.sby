[tasks]
prove
pair

[options]
timeout 600
prove: mode prove
pair: mode prove

[engines]
prove: abc pdr
pair: abc pdr

[script]
prove: read_slang -DFORMAL -DSYNTHESIS rtl/common/ppn_pkg.sv rtl/common/ppn_fifo.sv dv/formal/free/ppn_ram_sp.sv rtl/ni/ppn_ni_pkg.sv rtl/ni/ppn_ni_txbuf.sv rtl/ni/ppn_ni_exec.sv dv/formal/ppn_formal_hold.sv --top ppn_formal_hold
pair: read_slang -DFORMAL -DSYNTHESIS rtl/common/ppn_pkg.sv rtl/common/ppn_fifo.sv dv/formal/free/ppn_ram_sp.sv rtl/ni/ppn_ni_pkg.sv rtl/ni/ppn_ni_txbuf.sv rtl/ni/ppn_ni_exec.sv rtl/common/ppn_crc32.sv rtl/ni/ppn_ni_inject.sv dv/formal/ppn_formal_pair.sv --top ppn_formal_pair
prove: prep -top ppn_formal_hold
pair: prep -top ppn_formal_pair

[files]
rtl rtl
dv/formal/ppn_formal_hold.sv dv/formal/ppn_formal_hold.sv
dv/formal/ppn_formal_pair.sv dv/formal/ppn_formal_pair.sv
dv/formal/free/ppn_ram_sp.sv dv/formal/free/ppn_ram_sp.sv
