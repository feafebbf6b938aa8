[tasks]
bmc

[options]
timeout 3600
bmc: mode bmc
bmc: depth 8

[engines]
bmc: abc bmc3

[script]
read_slang -DFORMAL -DSYNTHESIS -f rtl/ppn_common.f -f rtl/ppn_router.f dv/formal/ppn_formal_mesh.sv --top ppn_formal_mesh
prep -top ppn_formal_mesh

[files]
rtl rtl
dv/formal/ppn_formal_mesh.sv dv/formal/ppn_formal_mesh.sv
