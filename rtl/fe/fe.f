+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/fe/ia_fe_pkg.sv
-f rtl/macros/macros.f
rtl/common/ia_fifo.sv
rtl/common/ia_rr_arb.sv
rtl/common/ia_ram.sv
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
rtl/common/ia_err_gather.sv
rtl/fe/ia_fe_rob.sv
rtl/fe/ia_fe_rd.sv
rtl/fe/ia_fe_wr.sv
rtl/fe/ia_fe_port.sv
rtl/fe/ia_fe_xbar.sv
rtl/fe/ia_fe.sv
