# the mutant adds a third VC iteration that indexes past the credit and idle arrays, which slang
# reports as out-of-bounds, so the gate reads it as a warning and drops those accesses as the
# language does; TileId is the ni unit testbench's
[gold]
read_slang -DSYNTHESIS gold/rtl/common/ppn_pkg.sv gold/rtl/common/ppn_crc32.sv gold/rtl/ni/ppn_ni_pkg.sv gold/rtl/ni/ppn_ni_inject.sv --top ppn_ni_inject -G TileId=5
prep -top ppn_ni_inject

[gate]
read_slang -DSYNTHESIS -Wno-error=index-oob rtl/common/ppn_pkg.sv rtl/common/ppn_crc32.sv rtl/ni/ppn_ni_pkg.sv rtl/ni/ppn_ni_inject.sv --top ppn_ni_inject -G TileId=5
prep -top ppn_ni_inject

[strategy sat]
use sat
depth 5
