# The mutant's merge loop runs one byte past the line. That pass writes bits
# above the top of merged_data, which the language ignores, and reads a
# strobe bit and data bytes that do not exist only to choose the value of that
# ignored write. Nothing else changes, so the two designs should have the
# same next state and outputs in every state.
#
# Both copies are elaborated at SetsPerSlice=16, the smallest legal value.
# The bank RAMs, the SECDED beat encoders and decoders, and every register
# without a reset are cut in both copies as in the M019 proof: the output of
# each becomes an input shared by the two copies and its inputs become
# outputs. The registers with a reset stay. equiv_make pairs every named
# signal of the two copies, equiv_simple proves each pair from the shared
# inputs and the paired register outputs, and equiv_induct proves the pairs
# over time by induction. Their reset values are part of the proof, because
# async2sync puts the reset value in front of each register output. The
# proof passes only if equiv_status finds no unproven pair.
read_slang -D SYNTHESIS -G SetsPerSlice=16 --empty-blackboxes --blackboxed-module ia_err_gather -I gold/rtl/common gold/rtl/pkg/ia_llc_pkg.sv gold/rtl/pkg/ia_slice_pkg.sv dv/mutants/eqy/cut_modules.sv gold/rtl/common/ia_err_gather.sv gold/rtl/slice/ia_data_wbuf.sv gold/rtl/slice/ia_data_bout.sv gold/rtl/slice/ia_data_sched.sv gold/rtl/slice/ia_data_array.sv --top ia_data_array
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

read_slang -D SYNTHESIS -G SetsPerSlice=16 --empty-blackboxes --blackboxed-module ia_err_gather -I gate/rtl/common gate/rtl/pkg/ia_llc_pkg.sv gate/rtl/pkg/ia_slice_pkg.sv dv/mutants/eqy/cut_modules.sv gate/rtl/common/ia_err_gather.sv gate/rtl/slice/ia_data_wbuf.sv gate/rtl/slice/ia_data_bout.sv gate/rtl/slice/ia_data_sched.sv gate/rtl/slice/ia_data_array.sv --top ia_data_array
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
async2sync
equiv_make gold_top gate_top equiv
hierarchy -top equiv
equiv_simple
equiv_induct
equiv_status -assert
