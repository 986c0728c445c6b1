# Mutant M20 against the product: the reset value of stop_q in the block
# controller of iteration control made 1. The miter of one block controller is
# proved by k-induction for the first and the last context of each build.

[tasks]
small_first
small_last
large_first
large_last

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small_first: read_slang -D FORMAL -G NumSiso=4 -G Context=0 --top mct_fv_m20 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_iter_seq.sv gold_mct_iter_block.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_iter_seq.sv gate_mct_iter_block.sv mct_fv_m20.sv
small_last: read_slang -D FORMAL -G NumSiso=4 -G Context=1 --top mct_fv_m20 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_iter_seq.sv gold_mct_iter_block.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_iter_seq.sv gate_mct_iter_block.sv mct_fv_m20.sv
large_first: read_slang -D FORMAL -G NumSiso=16 -G Context=0 --top mct_fv_m20 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_iter_seq.sv gold_mct_iter_block.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_iter_seq.sv gate_mct_iter_block.sv mct_fv_m20.sv
large_last: read_slang -D FORMAL -G NumSiso=16 -G Context=3 --top mct_fv_m20 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_iter_seq.sv gold_mct_iter_block.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_iter_seq.sv gate_mct_iter_block.sv mct_fv_m20.sv
prep -top mct_fv_m20

[files]
gold_mct_pkg.sv gold/rtl/mct_pkg.sv
gold_mct_iter_pkg.sv gold/rtl/mct_iter_pkg.sv
gold_mct_iter_seq.sv gold/rtl/mct_iter_seq.sv
gold_mct_iter_block.sv gold/rtl/mct_iter_block.sv
gate_mct_pkg.sv gate/rtl/mct_pkg.sv
gate_mct_iter_pkg.sv gate/rtl/mct_iter_pkg.sv
gate_mct_iter_seq.sv gate/rtl/mct_iter_seq.sv
gate_mct_iter_block.sv gate/rtl/mct_iter_block.sv
mct_fv_m20.sv gold/formal/equiv/mct_fv_m20.sv
