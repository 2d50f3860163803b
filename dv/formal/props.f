+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/slice/ia_dir_pkg.sv
rtl/fe/ia_fe_pkg.sv
rtl/common/ia_fifo.sv
rtl/common/ia_rr_arb.sv
rtl/top/ia_host_credit.sv
rtl/slice/ia_pool_alloc.sv
rtl/cfg/ia_cfg_maint.sv
rtl/slice/ia_dir_engine.sv
rtl/slice/ia_dir_hold.sv
rtl/slice/ia_retry_queue.sv
rtl/common/ia_ram.sv
rtl/common/ia_secded_enc.sv
rtl/common/ia_secded_dec.sv
rtl/fe/ia_fe_rob.sv
rtl/fe/ia_fe_rd.sv
-f rtl/macros/macros.f
dv/formal/ia_fifo_props.sv
dv/formal/ia_rr_arb_props.sv
dv/formal/ia_host_credit_props.sv
dv/formal/ia_pool_alloc_props.sv
dv/formal/ia_cfg_maint_props.sv
dv/formal/ia_dir_engine_props.sv
dv/formal/ia_dir_hold_props.sv
dv/formal/ia_retry_queue_props.sv
dv/formal/ia_fe_rob_props.sv
dv/formal/ia_fe_rd_props.sv
dv/formal/ia_props_tb.sv
