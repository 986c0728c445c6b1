# Encode job table of the context unit, 320 MHz, units of ps
current_design mct_desc_ctx_enc

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Abort and the column permutation are register file flops
mct_input_delay $flop_launch_max [get_ports {regs_ctx_abort* regs_ctx_colperm*}]

# The accept follows the weighted round-robin grant through the head class
# check, and the accepted descriptor is the head selected by its queue
mct_input_delay $share [get_ports {accept_valid accept_queue* accept_sq_index* accept_desc*}]

# The encoder's job ready and results are flops or pass a gate or two
mct_input_delay $light_share [get_ports enc_ctx_*]

# The retire stage picks the slot to read and takes it in the same cycle,
# after its arbitration over the queues
mct_input_delay $share [get_ports {cpl_read_slot* cpl_taken}]

# Every output enters logic before a flop: the completion order and the
# head state of the context unit, the encoder's job handshake and the
# retire stage's pick
mct_output_delay $share [all_outputs]
