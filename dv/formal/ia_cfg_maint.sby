[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_llc_pkg.sv ia_cfg_maint.sv ia_cfg_maint_props.sv --top ia_cfg_maint_props
prep -top ia_cfg_maint_props

[files]
../../rtl/common/ia_assert.svh
../../rtl/pkg/ia_llc_pkg.sv
../../rtl/cfg/ia_cfg_maint.sv
ia_cfg_maint_props.sv
