# The mutant's merge loop runs one byte past the line. That iteration writes
# bits above the top of merged_data, which the language ignores, and reads a
# strobe bit that does not exist only to choose the value of that ignored
# write. The SRAM macros and the beat encoders and decoders are black boxes,
# the same in both designs and matched by instance name, so their inputs are
# proved equal and their outputs taken as equal.
[options]

[gold]
read_slang -D SYNTHESIS --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module ia_data_beat_enc --blackboxed-module ia_data_beat_dec -I gold/rtl/common gold/rtl/pkg/ia_llc_pkg.sv gold/rtl/pkg/ia_slice_pkg.sv gold/rtl/common/ia_ram.sv gold/rtl/common/ia_secded_enc.sv gold/rtl/common/ia_secded_dec.sv gold/rtl/slice/ia_data_beat_enc.sv gold/rtl/slice/ia_data_beat_dec.sv gold/rtl/slice/ia_data_array.sv gold/rtl/macros/fakeram7_128x64.sv gold/rtl/macros/fakeram7_256x256.sv gold/rtl/macros/fakeram7_256x32.sv gold/rtl/macros/fakeram7_256x34.sv gold/rtl/macros/fakeram7_64x21.sv gold/rtl/macros/fakeram7_64x25.sv gold/rtl/macros/fakeram7_64x256.sv gold/rtl/macros/fakeram7_64x28.sv gold/rtl/macros/fakeram_256x128.sv gold/rtl/macros/fakeram_256x64.sv gold/rtl/macros/fakeram_64x20.sv gold/rtl/macros/fakeram_64x22.sv --top ia_data_array
prep -flatten -top ia_data_array
memory_map
opt -fast

[gate]
read_slang -D SYNTHESIS --blackboxed-module fakeram7_128x64 --blackboxed-module fakeram7_256x256 --blackboxed-module fakeram7_256x32 --blackboxed-module fakeram7_256x34 --blackboxed-module fakeram7_64x21 --blackboxed-module fakeram7_64x25 --blackboxed-module fakeram7_64x256 --blackboxed-module fakeram7_64x28 --blackboxed-module fakeram_256x128 --blackboxed-module fakeram_256x64 --blackboxed-module fakeram_64x20 --blackboxed-module fakeram_64x22 --blackboxed-module ia_data_beat_enc --blackboxed-module ia_data_beat_dec -I gate/rtl/common gate/rtl/pkg/ia_llc_pkg.sv gate/rtl/pkg/ia_slice_pkg.sv gate/rtl/common/ia_ram.sv gate/rtl/common/ia_secded_enc.sv gate/rtl/common/ia_secded_dec.sv gate/rtl/slice/ia_data_beat_enc.sv gate/rtl/slice/ia_data_beat_dec.sv gate/rtl/slice/ia_data_array.sv gate/rtl/macros/fakeram7_128x64.sv gate/rtl/macros/fakeram7_256x256.sv gate/rtl/macros/fakeram7_256x32.sv gate/rtl/macros/fakeram7_256x34.sv gate/rtl/macros/fakeram7_64x21.sv gate/rtl/macros/fakeram7_64x25.sv gate/rtl/macros/fakeram7_64x256.sv gate/rtl/macros/fakeram7_64x28.sv gate/rtl/macros/fakeram_256x128.sv gate/rtl/macros/fakeram_256x64.sv gate/rtl/macros/fakeram_64x20.sv gate/rtl/macros/fakeram_64x22.sv --top ia_data_array
prep -flatten -top ia_data_array
memory_map
opt -fast

[strategy sat]
use sat
depth 1
