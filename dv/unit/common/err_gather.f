+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/common/ia_err_gather.sv
dv/unit/common/ia_err_gather_tb.sv
