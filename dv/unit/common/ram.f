+incdir+rtl/common
-f rtl/macros/macros.f
rtl/common/ia_ram.sv
dv/unit/common/ia_ram_check.sv
dv/unit/common/ia_ram_tb.sv
