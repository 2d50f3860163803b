+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_slice_pkg.sv
rtl/slice/ia_stash_engine.sv
dv/unit/stash/ia_stash_engine_tb.sv
