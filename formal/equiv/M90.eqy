# Mutant M90 against the product: the column advance loop also runs for side 2, which
# writes past the end of advance_col. The address unit is the same file on both sides,
# so both read it whole.

[gold]
read_slang --top mct_enc_trellis gold/rtl/mct_pkg.sv gold/rtl/mct_enc_low_pkg.sv gold/rtl/mct_enc_pkg.sv gold/rtl/mct_qpp_agu.sv gold/rtl/mct_enc_trellis.sv
prep -top mct_enc_trellis

[gate]
read_slang --top mct_enc_trellis gate/rtl/mct_pkg.sv gate/rtl/mct_enc_low_pkg.sv gate/rtl/mct_enc_pkg.sv gate/rtl/mct_qpp_agu.sv gate/rtl/mct_enc_trellis.sv
prep -top mct_enc_trellis

[strategy sby]
use sby
depth 5
