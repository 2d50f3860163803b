[options]
mode bmc
depth 10

[engines]
abc bmc3

[script]
read_slang -G RefBursts=32 -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_llc_pkg.sv ia_fe_pkg.sv ia_ram_model.sv ia_fifo.sv ia_secded_enc_model.sv ia_secded_dec_model.sv ia_fe_rob.sv ia_fe_rd.sv ia_fe_rd_props.sv --top ia_fe_rd_props
prep -flatten -top ia_fe_rd_props
memory_map

[files]
../../rtl/common/ia_assert.svh
../../rtl/pkg/ia_llc_pkg.sv
../../rtl/fe/ia_fe_pkg.sv
ia_ram_model.sv
../../rtl/common/ia_fifo.sv
ia_secded_enc_model.sv
ia_secded_dec_model.sv
../../rtl/fe/ia_fe_rob.sv
../../rtl/fe/ia_fe_rd.sv
ia_fe_rd_props.sv
