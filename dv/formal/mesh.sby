[tasks]
tt
link
cut
cover

[options]
tt: timeout 600
link: timeout 600
cut: timeout 600
cover: timeout 1200
tt: mode prove
tt: depth 1
link: mode prove
link: depth 1
cut: mode prove
cut: depth 1
cover: mode cover
cover: depth 13

[engines]
tt: smtbmc bitwuzla
link: smtbmc bitwuzla
cut: smtbmc bitwuzla
cover: smtbmc yices

[script]
tt: read_slang --unroll-limit=100000 -DFORMAL -DSYNTHESIS -DPROVE_TT rtl/common/ppn_pkg.sv -f rtl/ppn_router.f dv/formal/free/ppn_guard_walk.sv rtl/guard/ppn_guard.sv dv/formal/ppn_formal_mesh.sv --top ppn_formal_mesh
link: read_slang --unroll-limit=100000 -DFORMAL -DSYNTHESIS -DPROVE_LINK rtl/common/ppn_pkg.sv -f rtl/ppn_router.f dv/formal/free/ppn_guard_walk.sv rtl/guard/ppn_guard.sv dv/formal/ppn_formal_mesh.sv --top ppn_formal_mesh
cut: read_slang --unroll-limit=100000 -DFORMAL -DSYNTHESIS -DPROVE_CUT rtl/common/ppn_pkg.sv -f rtl/ppn_router.f dv/formal/free/ppn_guard_walk.sv rtl/guard/ppn_guard.sv dv/formal/ppn_formal_mesh.sv --top ppn_formal_mesh
cover: read_slang --unroll-limit=100000 -DFORMAL -DSYNTHESIS -DCOVER rtl/common/ppn_pkg.sv -f rtl/ppn_router.f dv/formal/free/ppn_guard_walk.sv rtl/guard/ppn_guard.sv dv/formal/ppn_formal_mesh.sv --top ppn_formal_mesh
prep -top ppn_formal_mesh
# free the walk's outputs first, because opt would turn them into undefined constants
setundef -undriven -anyseq
# buffers as registers, so that opt removes the data bits the harness ties to zero, and -keepdc
# because opt -full alone picks values for undefined bits and made edge outputs send flits
memory_map -formal
opt -full -keepdc

[files]
rtl rtl
dv/formal/ppn_formal_mesh.sv dv/formal/ppn_formal_mesh.sv
dv/formal/free/ppn_guard_walk.sv dv/formal/free/ppn_guard_walk.sv
