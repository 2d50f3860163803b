# The mutant resets rs_last_q to one instead of zero. The flag is written
# with every beat captured into the fill stage, in the cycle that sets
# rs_valid_q, and cleared only under rs_go. Every read of it (memory R ready,
# fill_done_o and the pool row address) is qualified by rs_valid_q, directly
# or through rs_go. The two designs should therefore agree from reset on
# every input sequence.
#
# The module has no parameters. Both copies are reset together at the start.
# The storage without a reset (the pool bank RAMs, the write FIFO entries and
# every register with no reset) is cut in both copies: its output becomes one
# free input shared by the two copies and its inputs (next value, or enable,
# write enable, address and write data) become outputs that the miter
# compares with the module outputs. The SECDED beat encoders and decoders,
# the error gatherer, the pool allocator and the outward line engines are cut
# the same way at their ports. Each of these is the same module in both
# copies and starts from the same reset state, so while its inputs agree,
# which the proof asserts in every cycle, its outputs agree too, and one
# shared free value covers every value it can produce.
#
# Every register with a reset except rs_last_q is cut as well, at its output
# wire (expose -cut): its readers take one free input shared by both copies,
# and the register itself stays in each copy and is compared as an output.
# Before this cut was added the proof of the whole module did not finish in
# 35 minutes once the error gatherer had joined it, because the copies stayed
# apart downstream of every register. rs_valid_q is cut too, but its readers
# in both copies take the design's register (M027_miter.v), while the
# mutant's own register is compared with it. That holds only while the two
# agree, which is what the proof shows, so the substitution is sound and
# leaves the two copies different only in the cone of rs_last_q.
#
# The probe bound into both copies (ia_mem_if_fill_probe.sv) adds two
# compared outputs, the valid flag and the flag under it, so the relation the
# proof needs is part of the property. A cut can only make the proof fail
# where the uncut designs agree, never pass where they differ.
#
# The reader order is built in a process that writes its entries at computed
# positions, which Yosys reads as a combinational loop through the entries it
# keeps, and the AIGER writer refuses that loop. The order is therefore cut
# like the storage above: it becomes one free input of both copies, and the
# value the process computes becomes an output that the miter compares.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS --empty-blackboxes --blackboxed-module ia_pool_alloc --blackboxed-module ia_pool_out --blackboxed-module ia_err_gather -I gold/rtl/common gold/rtl/pkg/ia_llc_pkg.sv gold/rtl/pkg/ia_slice_pkg.sv cut_modules.sv gold/rtl/common/ia_err_gather.sv gold/rtl/common/ia_fifo.sv gold/rtl/slice/ia_pool_alloc.sv gold/rtl/slice/ia_pool_out.sv gold/rtl/slice/ia_pool_lanes.sv gold/rtl/slice/ia_pool_readers.sv gold/rtl/slice/ia_mem_wr.sv gold/rtl/slice/ia_pool_fill.sv gold/rtl/slice/ia_mem_if.sv ia_mem_if_fill_probe.sv --top ia_mem_if
hierarchy -top ia_mem_if
proc
flatten
expose w:u_fill.u_fill_probe.valid_o w:u_fill.u_fill_probe.read_last_o
memory -nordff
opt_clean
dffunmap
expose -evert t:ia_ram t:ia_data_beat_enc t:ia_data_beat_dec t:ia_pool_alloc t:ia_pool_out t:ia_err_gather
expose -evert-dff t:$dff
expose -cut w:reader_order
expose -cut w:*_q w:u_fill.u_fill_probe.* %d w:u_fill.rs_last_q %d
rename ia_mem_if gold_top
design -stash gold

read_slang -D SYNTHESIS --empty-blackboxes --blackboxed-module ia_pool_alloc --blackboxed-module ia_pool_out --blackboxed-module ia_err_gather -I gate/rtl/common gate/rtl/pkg/ia_llc_pkg.sv gate/rtl/pkg/ia_slice_pkg.sv cut_modules.sv gate/rtl/common/ia_err_gather.sv gate/rtl/common/ia_fifo.sv gate/rtl/slice/ia_pool_alloc.sv gate/rtl/slice/ia_pool_out.sv gate/rtl/slice/ia_pool_lanes.sv gate/rtl/slice/ia_pool_readers.sv gate/rtl/slice/ia_mem_wr.sv gate/rtl/slice/ia_pool_fill.sv gate/rtl/slice/ia_mem_if.sv ia_mem_if_fill_probe.sv --top ia_mem_if
hierarchy -top ia_mem_if
proc
flatten
expose w:u_fill.u_fill_probe.valid_o w:u_fill.u_fill_probe.read_last_o
memory -nordff
opt_clean
dffunmap
expose -evert t:ia_ram t:ia_data_beat_enc t:ia_data_beat_dec t:ia_pool_alloc t:ia_pool_out t:ia_err_gather
expose -evert-dff t:$dff
expose -cut w:reader_order
expose -cut w:*_q w:u_fill.u_fill_probe.* %d w:u_fill.rs_last_q %d
rename ia_mem_if gate_top
design -stash gate

design -copy-from gold gold_top
design -copy-from gate gate_top
miter -equiv -flatten -make_assert -make_outputs gold_top gate_top miter
read_verilog -formal M027_miter.v
hierarchy -top m027_miter
proc
flatten
setundef -undriven -anyseq

[files]
gold gold
gate gate
cut_modules.sv dv/mutants/eqy/cut_modules.sv
M027_miter.v dv/mutants/eqy/M027_miter.v
ia_mem_if_fill_probe.sv dv/mutants/eqy/ia_mem_if_fill_probe.sv
