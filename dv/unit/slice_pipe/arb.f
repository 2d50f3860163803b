+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_slice_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/slice/ia_slice_pipe_arb.sv
dv/unit/slice_pipe/ia_slice_pipe_arb_tb.sv
