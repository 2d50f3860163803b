+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/slice/ia_dir_pkg.sv
rtl/slice/ia_dir_engine.sv
dv/unit/dir_engine/ia_dir_engine_tb.sv
