+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/pkg/ia_host_pkg.sv
rtl/common/ia_rr_arb.sv
rtl/top/ia_host_store.sv
rtl/top/ia_host_credit.sv
rtl/top/ia_host_out.sv
rtl/top/ia_host_port.sv
dv/unit/host_port/ia_host_port_tb.sv
