[tasks]
bmc
prove

[options]
timeout 600
bmc: mode bmc
bmc: depth 20
prove: mode prove

[engines]
bmc: smtbmc yices
prove: abc pdr

[script]
bmc: read_slang -DFORMAL -DSYNTHESIS -f rtl/ppn_common.f -f rtl/ppn_guard.f dv/formal/ppn_formal_guard.sv --top ppn_formal_guard
prove: read_slang -DFORMAL -DSYNTHESIS rtl/common/ppn_pkg.sv rtl/common/ppn_secded_enc.sv rtl/common/ppn_secded_dec.sv dv/formal/free/ppn_ram_sp.sv -f rtl/ppn_guard.f dv/formal/ppn_formal_guard.sv --top ppn_formal_guard
prep -top ppn_formal_guard

[files]
rtl rtl
dv/formal/ppn_formal_guard.sv dv/formal/ppn_formal_guard.sv
dv/formal/free/ppn_ram_sp.sv dv/formal/free/ppn_ram_sp.sv
