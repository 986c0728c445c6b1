# Completion order and retire of the context unit, 320 MHz, units of ps
current_design mct_desc_ctx_retire

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Ring sizes are register file flops
mct_input_delay $flop_launch_max [get_ports regs_ctx_sq_size_log2*]

# The accept follows the weighted round-robin grant, and its order entry and
# error record are the head selected by its queue
mct_input_delay $share [get_ports {accept_valid accept_flush accept_queue* accept_entry*
  accept_error* accept_sq_index*}]

# A job table slot is ready on a compare of its flops, and the record read
# back is a slot select driven by our own pick
mct_input_delay $light_share [get_ports {decode_ready* encode_ready*}]
mct_input_delay $share [get_ports {decode_read_cpl* decode_read_code* encode_read_cpl*
  encode_read_code*}]

# The completion ready comes from the register file's completion writer
mct_input_delay $share [get_ports ctx_regs_cpl_ready]

# Every output enters logic before a flop: the head states and idle flag of
# the context unit, the job tables' read select and free pointers, and the
# register file's completion writer
mct_output_delay $share [all_outputs]
