# Mutant M104 against the product: the doubled step increment of the address unit
# takes remainder 2M as one wrap. Proved by k-induction with four lanes, the two
# sides sharing every register but delta_next2_q and the odd step.

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D FORMAL --top mct_fv_m104 gold_mct_pkg.sv gold_mct_qpp_agu.sv gate_mct_pkg.sv gate_mct_qpp_agu.sv mct_fv_m104.sv
prep -top mct_fv_m104
flatten
async2sync
dffunmap
opt_clean
write_rtlil split.il
exec -- python3 share_state.py split.il shared.il delta_next2_q odd_rem_q odd_sub_q
design -reset
read_rtlil shared.il
prep -top mct_fv_m104

[files]
gold_mct_pkg.sv gold/rtl/mct_pkg.sv
gold_mct_qpp_agu.sv gold/rtl/mct_qpp_agu.sv
gate_mct_pkg.sv gate/rtl/mct_pkg.sv
gate_mct_qpp_agu.sv gate/rtl/mct_qpp_agu.sv
mct_fv_m104.sv gold/formal/equiv/mct_fv_m104.sv
share_state.py gold/formal/equiv/share_state.py
