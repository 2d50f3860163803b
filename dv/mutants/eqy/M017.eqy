# The mutant's loop clears one element past the end of row_weight inside the
# constant function that builds the parity-check matrix. The elaborator
# rejects that write unless the out-of-bounds diagnostic is lowered to a
# warning, and the write is then ignored as the language requires. The matrix
# of every code used in the design is compared.
[options]

[gold]
read_slang -Wno-error=index-oob -D SYNTHESIS -I gold/rtl/common gold/rtl/common/ia_secded_enc.sv dv/mutants/eqy/ia_secded_enc_codes.sv --top ia_secded_enc_codes
prep -flatten -top ia_secded_enc_codes

[gate]
read_slang -Wno-error=index-oob -D SYNTHESIS -I gate/rtl/common gate/rtl/common/ia_secded_enc.sv dv/mutants/eqy/ia_secded_enc_codes.sv --top ia_secded_enc_codes
prep -flatten -top ia_secded_enc_codes

[strategy sat]
use sat
depth 1
