# The mutant's loop runs one way past the end of the row. The extra pass
# writes own[NumWays], which is outside the vector, so the write is ignored as
# the language requires, and every way of the row is decided as before. The
# elaborator rejects the write unless the out-of-bounds diagnostic is lowered
# to a warning. The module is combinational apart from its assertions.
[options]

[gold]
read_slang -Wno-error=index-oob -D SYNTHESIS -I gold/rtl/common gold/rtl/pkg/ia_llc_pkg.sv gold/rtl/pkg/ia_slice_pkg.sv gold/rtl/slice/ia_stash_engine.sv --top ia_stash_engine
prep -flatten -top ia_stash_engine

[gate]
read_slang -Wno-error=index-oob -D SYNTHESIS -I gate/rtl/common gate/rtl/pkg/ia_llc_pkg.sv gate/rtl/pkg/ia_slice_pkg.sv gate/rtl/slice/ia_stash_engine.sv --top ia_stash_engine
prep -flatten -top ia_stash_engine

[strategy sat]
use sat
depth 1
