[tasks]
bmc
wait
link
worm

[options]
timeout 600
bmc: mode bmc
bmc: depth 8
wait: mode bmc
wait: depth 16
link: mode prove
link: depth 1
worm: mode prove
worm: depth 1

[engines]
bmc: abc bmc3
wait: abc bmc3
link: smtbmc yices
worm: smtbmc bitwuzla

[script]
bmc: read_slang -DFORMAL -DSYNTHESIS -f rtl/ppn_common.f -f rtl/ppn_router.f dv/formal/ppn_formal_router.sv --top ppn_formal_router
wait: read_slang -DFORMAL -DSYNTHESIS -DPROVE_PROGRESS -G VcDepth=2 -f rtl/ppn_common.f -f rtl/ppn_router.f dv/formal/ppn_formal_router.sv --top ppn_formal_router
link: read_slang -DFORMAL -DSYNTHESIS -DPROVE_LINK -f rtl/ppn_common.f -f rtl/ppn_router.f dv/formal/ppn_formal_router.sv --top ppn_formal_router
worm: read_slang -DFORMAL -DSYNTHESIS -DPROVE_WORM -f rtl/ppn_common.f -f rtl/ppn_router.f dv/formal/ppn_formal_router.sv --top ppn_formal_router
prep -top ppn_formal_router

[files]
rtl rtl
dv/formal/ppn_formal_router.sv dv/formal/ppn_formal_router.sv
