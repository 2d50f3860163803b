# The mutant's cost loop also visits row CheckBits of every candidate column.
# The candidates run below 1 << CheckBits, so that bit of the value is always
# zero and the out-of-range row weight is never added. The reading options
# are those of M017.eqy. The matrix of every code used in the design is
# compared.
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
