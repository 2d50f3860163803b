+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/slice/ia_dir_pkg.sv
rtl/slice/ia_slice_pipe_maint.sv
dv/unit/maint_pass/ia_maint_pass_tb.sv
