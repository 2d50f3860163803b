+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/slice/ia_part_repl.sv
dv/unit/slice_pipe/ia_part_repl_tb.sv
