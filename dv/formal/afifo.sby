[tasks]
safe
drain
open
cover

[options]
multiclock on
safe: mode prove
drain: mode prove
open: mode prove
cover: mode cover
cover: depth 48
safe: timeout 1200
drain: timeout 3000
open: timeout 1200
cover: timeout 1200

[engines]
safe: abc pdr
drain: abc pdr
open: abc pdr
cover: smtbmc yices

[script]
safe: read_slang -DFORMAL -DSYNTHESIS -DPROVE_SAFE -f rtl/ppn_common.f dv/formal/ppn_formal_afifo.sv --top ppn_formal_afifo
drain: read_slang -DFORMAL -DSYNTHESIS -DPROVE_DRAIN -f rtl/ppn_common.f dv/formal/ppn_formal_afifo.sv --top ppn_formal_afifo
open: read_slang -DFORMAL -DSYNTHESIS -DPROVE_OPEN -f rtl/ppn_common.f dv/formal/ppn_formal_afifo.sv --top ppn_formal_afifo
cover: read_slang -DFORMAL -DSYNTHESIS -DCOVER -f rtl/ppn_common.f dv/formal/ppn_formal_afifo.sv --top ppn_formal_afifo
prep -top ppn_formal_afifo
# the harness registers take one value per solver step, and clk2fflogic models the two clocks
formalff -clk2ff w:gclk_i %co:+[CLK] w:gclk_i %d

[files]
rtl rtl
dv/formal/ppn_formal_afifo.sv dv/formal/ppn_formal_afifo.sv
