+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/common/ia_ram.sv
rtl/macros/fakeram7_64x28.sv
rtl/macros/fakeram_64x20.sv
rtl/cfg/ia_cfg_argmax.sv
rtl/cfg/ia_cfg_counters.sv
rtl/cfg/ia_cfg_errlog.sv
rtl/cfg/ia_cfg_maint.sv
rtl/cfg/ia_cfg.sv
dv/unit/cfg/ia_cfg_tb.sv
