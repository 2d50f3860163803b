[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -G FreePorts=4 -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_llc_pkg.sv ia_pool_alloc.sv ia_pool_alloc_props.sv --top ia_pool_alloc_props
prep -flatten -top ia_pool_alloc_props

[files]
../../rtl/common/ia_assert.svh
../../rtl/pkg/ia_llc_pkg.sv
../../rtl/slice/ia_pool_alloc.sv
ia_pool_alloc_props.sv
