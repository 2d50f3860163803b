+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_slice_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/slice/ia_dir_pkg.sv
rtl/common/ia_fifo.sv
rtl/common/ia_rr_arb.sv
rtl/common/ia_ram.sv
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
rtl/common/ia_err_gather.sv
-f rtl/macros/macros.f
-f rtl/slice/slice.f
dv/unit/slice_pipe/ia_slice_tb.sv
