+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/common/ia_rr_arb.sv
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
rtl/common/ia_ram.sv
-f rtl/macros/macros.f
rtl/slice/ia_tag_array.sv
dv/unit/tag_array/tb_ia_tag_array.sv
