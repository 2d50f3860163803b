+incdir+rtl/common
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
dv/unit/common/ia_secded_check.sv
dv/unit/common/ia_secded_tb.sv
