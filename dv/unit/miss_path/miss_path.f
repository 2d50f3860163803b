+incdir+rtl/common
-f rtl/macros/macros.f
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_slice_pkg.sv
rtl/common/ia_fifo.sv
rtl/common/ia_rr_arb.sv
rtl/common/ia_ram.sv
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
rtl/common/ia_err_gather.sv
rtl/slice/ia_data_beat_enc.sv
rtl/slice/ia_data_beat_dec.sv
rtl/slice/ia_pool_alloc.sv
rtl/slice/ia_pool_lanes.sv
rtl/slice/ia_pool_readers.sv
rtl/slice/ia_mem_wr.sv
rtl/slice/ia_pool_out.sv
rtl/slice/ia_pool_fill.sv
rtl/slice/ia_mem_if.sv
rtl/slice/ia_tracker.sv
rtl/slice/ia_miss_path.sv
dv/unit/miss_path/ia_miss_path_tb.sv
