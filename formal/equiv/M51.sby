# Mutant M51 against the product: the parity rows that a low column port can
# never reach read as one instead of zero. Proved by k-induction on the
# matrices and bit selection with a 128-bit beat, the two sides sharing
# their registers.

[tasks]
miter
setup

[options]
mode prove
miter: depth 1
setup: depth 28

[engines]
smtbmc yices

[script]
miter: read_slang -D FORMAL --top mct_fv_low_ports gold_mct_pkg.sv gold_mct_enc_low_pkg.sv gold_mct_enc_pkg.sv gold_mct_enc_matrix.sv gold_mct_enc_select.sv gate_mct_pkg.sv gate_mct_enc_low_pkg.sv gate_mct_enc_pkg.sv gate_mct_enc_matrix.sv gate_mct_enc_select.sv mct_fv_low_ports.sv
setup: read_slang -D FORMAL --top mct_fv_setup_walk gold_mct_pkg.sv gold_mct_enc_low_pkg.sv gold_mct_enc_pkg.sv gold_mct_enc_setup.sv mct_fv_setup_walk.sv
miter: prep -top mct_fv_low_ports
miter: flatten
miter: async2sync
miter: dffunmap
miter: opt_clean
miter: write_rtlil split.il
miter: exec -- python3 share_state.py split.il shared.il
miter: design -reset
miter: read_rtlil shared.il
miter: prep -top mct_fv_low_ports
setup: prep -top mct_fv_setup_walk

[files]
gold_mct_pkg.sv gold/rtl/mct_pkg.sv
gold_mct_enc_low_pkg.sv gold/rtl/mct_enc_low_pkg.sv
gold_mct_enc_pkg.sv gold/rtl/mct_enc_pkg.sv
gold_mct_enc_matrix.sv gold/rtl/mct_enc_matrix.sv
gold_mct_enc_select.sv gold/rtl/mct_enc_select.sv
gate_mct_pkg.sv gate/rtl/mct_pkg.sv
gate_mct_enc_low_pkg.sv gate/rtl/mct_enc_low_pkg.sv
gate_mct_enc_pkg.sv gate/rtl/mct_enc_pkg.sv
gate_mct_enc_matrix.sv gate/rtl/mct_enc_matrix.sv
gate_mct_enc_select.sv gate/rtl/mct_enc_select.sv
mct_fv_low_ports.sv gold/formal/equiv/mct_fv_low_ports.sv
gold_mct_enc_setup.sv gold/rtl/mct_enc_setup.sv
mct_fv_setup_walk.sv gold/formal/equiv/mct_fv_setup_walk.sv
share_state.py gold/formal/equiv/share_state.py
