+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/top/ia_quota.sv
dv/unit/quota/ia_quota_tb.sv
