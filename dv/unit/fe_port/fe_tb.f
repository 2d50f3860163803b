-f rtl/fe/fe.f
dv/unit/fe_port/fe_tb_pkg.sv
dv/unit/fe_port/fe_slice_model.sv
dv/unit/fe_port/fe_client.sv
dv/unit/fe_port/ia_fe_tb.sv
