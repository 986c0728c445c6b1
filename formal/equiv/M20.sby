# Mutant M20 against the product: the reset value of stop_q in iteration
# control made 1. The miter is proved by k-induction on the small and large
# lane counts, with the post unit and the hard-decision store cut out.

[tasks]
small
large

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
small: read_slang -D FORMAL -G NumSiso=4 -G AxiDataW=128 --top mct_fv_m20 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_iter_seq.sv gold_mct_iter_ctrl.sv gold_mct_fv_m20_post.sv gold_mct_fv_m20_hd_store.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_iter_seq.sv gate_mct_iter_ctrl.sv gate_mct_fv_m20_post.sv gate_mct_fv_m20_hd_store.sv mct_fv_m20.sv
large: read_slang -D FORMAL -G NumSiso=16 -G AxiDataW=256 --top mct_fv_m20 gold_mct_pkg.sv gold_mct_iter_pkg.sv gold_mct_iter_seq.sv gold_mct_iter_ctrl.sv gold_mct_fv_m20_post.sv gold_mct_fv_m20_hd_store.sv gate_mct_pkg.sv gate_mct_iter_pkg.sv gate_mct_iter_seq.sv gate_mct_iter_ctrl.sv gate_mct_fv_m20_post.sv gate_mct_fv_m20_hd_store.sv mct_fv_m20.sv
prep -top mct_fv_m20

[files]
gold_mct_pkg.sv gold/rtl/mct_pkg.sv
gold_mct_iter_pkg.sv gold/rtl/mct_iter_pkg.sv
gold_mct_iter_seq.sv gold/rtl/mct_iter_seq.sv
gold_mct_iter_ctrl.sv gold/rtl/mct_iter_ctrl.sv
gold_mct_fv_m20_post.sv gold/formal/equiv/mct_fv_m20_post.sv
gold_mct_fv_m20_hd_store.sv gold/formal/equiv/mct_fv_m20_hd_store.sv
gate_mct_pkg.sv gate/rtl/mct_pkg.sv
gate_mct_iter_pkg.sv gate/rtl/mct_iter_pkg.sv
gate_mct_iter_seq.sv gate/rtl/mct_iter_seq.sv
gate_mct_iter_ctrl.sv gate/rtl/mct_iter_ctrl.sv
gate_mct_fv_m20_post.sv gate/formal/equiv/mct_fv_m20_post.sv
gate_mct_fv_m20_hd_store.sv gate/formal/equiv/mct_fv_m20_hd_store.sv
mct_fv_m20.sv gold/formal/equiv/mct_fv_m20.sv
