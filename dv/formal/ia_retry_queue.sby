[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_llc_pkg.sv ia_retry_queue.sv ia_retry_queue_props.sv --top ia_retry_queue_props
prep -flatten -top ia_retry_queue_props

[files]
../../rtl/common/ia_assert.svh
../../rtl/pkg/ia_llc_pkg.sv
../../rtl/slice/ia_retry_queue.sv
ia_retry_queue_props.sv
