# Mutant M77 against the product: the duo-binary raw extrinsic loop also runs for z = 3,
# which writes past the end of raw_ext_s6

[gold]
read_slang --top mct_llr_ext gold/rtl/mct_pkg.sv gold/rtl/mct_llr_ext.sv
prep -top mct_llr_ext

[gate]
read_slang --top mct_llr_ext gate/rtl/mct_pkg.sv gate/rtl/mct_llr_ext.sv
prep -top mct_llr_ext

[strategy sby]
use sby
depth 5
