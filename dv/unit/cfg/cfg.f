+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/cfg/ia_cfg.sv
dv/unit/cfg/ia_cfg_tb.sv
