# Mutant M102 against the product: the read limit of the hard-decision reader cast to
# CountW - 1 bits, which still holds Depth - 2 = 2

[gold]
read_slang --top mct_iter_reader gold/rtl/mct_pkg.sv gold/rtl/mct_iter_pkg.sv gold/rtl/mct_fifo.sv gold/rtl/mct_iter_reader.sv
prep -top mct_iter_reader

[gate]
read_slang --top mct_iter_reader gate/rtl/mct_pkg.sv gate/rtl/mct_iter_pkg.sv gate/rtl/mct_fifo.sv gate/rtl/mct_iter_reader.sv
prep -top mct_iter_reader

[strategy sby]
use sby
depth 5
