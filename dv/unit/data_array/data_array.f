+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_slice_pkg.sv
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
rtl/common/ia_err_gather.sv
rtl/common/ia_ram.sv
-f rtl/macros/macros.f
rtl/slice/ia_data_beat_enc.sv
rtl/slice/ia_data_beat_dec.sv
rtl/slice/ia_data_wbuf.sv
rtl/slice/ia_data_bout.sv
rtl/slice/ia_data_sched.sv
rtl/slice/ia_data_array.sv
dv/unit/data_array/tb_ia_data_array.sv
