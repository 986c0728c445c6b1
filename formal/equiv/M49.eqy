# Mutant M49 against the product: the held row copy loop also runs over stream 2.
# The RAM wrapper is the same file on both sides, so it is read as a black box.

[gold]
read_slang --top mct_enc_staging gold/rtl/mct_pkg.sv gold/rtl/mct_enc_low_pkg.sv gold/rtl/mct_enc_pkg.sv gold/formal/equiv/mct_ram_1r1w_box.sv gold/rtl/mct_enc_staging.sv
prep -top mct_enc_staging

[gate]
read_slang --top mct_enc_staging gate/rtl/mct_pkg.sv gate/rtl/mct_enc_low_pkg.sv gate/rtl/mct_enc_pkg.sv gold/formal/equiv/mct_ram_1r1w_box.sv gate/rtl/mct_enc_staging.sv
prep -top mct_enc_staging

[strategy sby]
use sby
depth 5
