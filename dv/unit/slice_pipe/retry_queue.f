+incdir+rtl/common
rtl/pkg/ia_llc_pkg.sv
rtl/slice/ia_retry_queue.sv
dv/unit/slice_pipe/ia_retry_queue_tb.sv
