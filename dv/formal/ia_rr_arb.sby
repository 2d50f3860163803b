[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_rr_arb.sv ia_rr_arb_props.sv --top ia_rr_arb_props
prep -top ia_rr_arb_props

[files]
../../rtl/common/ia_assert.svh
../../rtl/common/ia_rr_arb.sv
ia_rr_arb_props.sv
