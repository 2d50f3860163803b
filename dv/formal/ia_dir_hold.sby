[options]
mode prove
depth 8

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_llc_pkg.sv ia_host_pkg.sv ia_dir_pkg.sv ia_dir_hold.sv ia_dir_hold_props.sv --top ia_dir_hold_props
prep -flatten -top ia_dir_hold_props

[files]
../../rtl/common/ia_assert.svh
../../rtl/pkg/ia_llc_pkg.sv
../../rtl/pkg/ia_host_pkg.sv
../../rtl/slice/ia_dir_pkg.sv
../../rtl/slice/ia_dir_hold.sv
ia_dir_hold_props.sv
