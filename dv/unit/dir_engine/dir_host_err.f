+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/slice/ia_dir_pkg.sv
rtl/common/ia_fifo.sv
rtl/common/ia_err_gather.sv
rtl/slice/ia_dir_engine.sv
rtl/slice/ia_dir_hold.sv
rtl/slice/ia_dir_hdat.sv
rtl/slice/ia_slice_pipe_host.sv
dv/unit/dir_engine/ia_dir_host_err_tb.sv
