# Mutant M78 against the product: the ARP registers of the address unit load
# on every command in LTE mode too. Proved by k-induction with four lanes, the
# two sides sharing every register but the ARP ones, with the ARP outputs
# compared once a walk has started with an init or a load.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D FORMAL --top mct_fv_m78 gold_mct_pkg.sv gold_mct_qpp_agu.sv gate_mct_pkg.sv gate_mct_qpp_agu.sv mct_fv_m78.sv
prep -top mct_fv_m78
flatten
async2sync
dffunmap
opt_clean
write_rtlil split.il
exec -- python3 share_state.py split.il shared.il arp_step_q arp_rem_q arp_lane_q
design -reset
read_rtlil shared.il
prep -top mct_fv_m78

[files]
gold_mct_pkg.sv gold/rtl/mct_pkg.sv
gold_mct_qpp_agu.sv gold/rtl/mct_qpp_agu.sv
gate_mct_pkg.sv gate/rtl/mct_pkg.sv
gate_mct_qpp_agu.sv gate/rtl/mct_qpp_agu.sv
mct_fv_m78.sv gold/formal/equiv/mct_fv_m78.sv
share_state.py gold/formal/equiv/share_state.py
