[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS -I . ia_assert.svh ia_fifo.sv ia_fifo_props.sv --top ia_fifo_props
prep -top ia_fifo_props
memory -nomap
memory_map

[files]
../../rtl/common/ia_assert.svh
../../rtl/common/ia_fifo.sv
ia_fifo_props.sv
