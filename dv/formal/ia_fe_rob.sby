[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_llc_pkg.sv ia_fe_pkg.sv ia_ram_model.sv ia_secded_enc_model.sv ia_secded_dec_model.sv ia_fe_rob.sv ia_fe_rob_props.sv --top ia_fe_rob_props
prep -flatten -top ia_fe_rob_props
memory_map

[files]
../../rtl/common/ia_assert.svh
../../rtl/pkg/ia_llc_pkg.sv
../../rtl/fe/ia_fe_pkg.sv
ia_ram_model.sv
ia_secded_enc_model.sv
ia_secded_dec_model.sv
../../rtl/fe/ia_fe_rob.sv
ia_fe_rob_props.sv
