# The mutant resets w_full_q to one instead of zero. The flag is written in
# the cycle that sets w_valid_q of its entry, and every read of it is
# qualified by that valid bit, either directly or through write_idx, which
# only names a ready and therefore valid entry when write_go is up. The two
# designs should therefore agree from reset on every input sequence.
#
# Both copies are elaborated at SetsPerSlice=16, the smallest legal value,
# and reset together at the start. The storage without a reset (the bank RAMs
# and every register with no reset) is cut in both copies: its output becomes
# one free input shared by the two copies and its inputs (next value, or
# enable, write enable, address and write data) become outputs that the miter
# compares with the module outputs. The SECDED beat encoders and decoders are
# cut the same way, because they are the same combinational function in both
# copies. Starting from equal contents, the storage of the two copies stays
# equal while its inputs agree, which the proof asserts in every cycle, so one
# shared free value covers every value the real storage can hold and the cut
# proves equivalence of the uncut designs. The registers with a reset stay in
# both copies, and abc pdr proves the miter for an unbounded number of cycles.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -G SetsPerSlice=16 --empty-blackboxes --blackboxed-module ia_err_gather -I gold/rtl/common gold/rtl/pkg/ia_llc_pkg.sv gold/rtl/pkg/ia_slice_pkg.sv cut_modules.sv gold/rtl/common/ia_err_gather.sv gold/rtl/slice/ia_data_wbuf.sv gold/rtl/slice/ia_data_bout.sv gold/rtl/slice/ia_data_sched.sv gold/rtl/slice/ia_data_array.sv --top ia_data_array
hierarchy -top ia_data_array
proc
flatten
memory -nordff
opt_clean
dffunmap
expose -evert t:ia_ram t:ia_data_beat_enc t:ia_data_beat_dec t:ia_err_gather
expose -evert-dff t:$dff
rename ia_data_array gold_top
design -stash gold

read_slang -D SYNTHESIS -G SetsPerSlice=16 --empty-blackboxes --blackboxed-module ia_err_gather -I gate/rtl/common gate/rtl/pkg/ia_llc_pkg.sv gate/rtl/pkg/ia_slice_pkg.sv cut_modules.sv gate/rtl/common/ia_err_gather.sv gate/rtl/slice/ia_data_wbuf.sv gate/rtl/slice/ia_data_bout.sv gate/rtl/slice/ia_data_sched.sv gate/rtl/slice/ia_data_array.sv --top ia_data_array
hierarchy -top ia_data_array
proc
flatten
memory -nordff
opt_clean
dffunmap
expose -evert t:ia_ram t:ia_data_beat_enc t:ia_data_beat_dec t:ia_err_gather
expose -evert-dff t:$dff
rename ia_data_array gate_top
design -stash gate

design -copy-from gold gold_top
design -copy-from gate gate_top
miter -equiv -flatten -make_assert gold_top gate_top miter
read_verilog -formal reset_miter.v
hierarchy -top reset_miter
proc
flatten
setundef -undriven -anyseq

[files]
gold gold
gate gate
cut_modules.sv dv/mutants/eqy/cut_modules.sv
reset_miter.v dv/mutants/eqy/reset_miter.v
