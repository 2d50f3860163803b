[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_host_credit.sv ia_host_credit_props.sv --top ia_host_credit_props
prep -top ia_host_credit_props

[files]
../../rtl/common/ia_assert.svh
../../rtl/top/ia_host_credit.sv
ia_host_credit_props.sv
