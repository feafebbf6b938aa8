# the mutant assigns one bit past the top of the position vector, which slang reports as an
# out-of-bounds index, so the gate reads it as a warning and drops the write as the language does
[gold]
read_slang -DSYNTHESIS gold/rtl/common/ppn_secded_dec.sv --top ppn_secded_dec -G DataW=32
prep -top ppn_secded_dec

[gate]
read_slang -DSYNTHESIS -Wno-error=index-oob rtl/common/ppn_secded_dec.sv --top ppn_secded_dec -G DataW=32
prep -top ppn_secded_dec

[strategy sat]
use sat
depth 5
