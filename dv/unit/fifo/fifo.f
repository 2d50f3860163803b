+incdir+rtl/common
rtl/common/ia_fifo.sv
dv/unit/fifo/ia_fifo_tb.sv
