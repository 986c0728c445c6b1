# Iteration control of one block context, 320 MHz, units of ps
current_design mct_iter_block

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Seen aborts are flops of iteration control, the fence mask a register of
# the register file, and the configuration the context unit's output register
mct_input_delay $flop_launch_max [get_ports {abort_seen* global_fence_mask* commit_cfg*}]

# The commit waits on a free group, the post unit's ready and the order
# queue, and the buffer is picked from the other contexts' status. Grant,
# holds and verdicts come from the priority chain over the contexts and the
# post unit's state. Pipe idle gathers the decoder's valid flags of the context.
mct_input_delay $share [get_ports {commit commit_buffer post_grant hold* verdict_valid
  verdict_crc_pass verdict_stable pipe_idle}]

# Configuration, issue and address commands are picked by segment owner in
# the decoder, and the status decodes segment ownership in iteration control.
# Requests and retires feed the grant chain and the order queue.
mct_output_delay $share [all_outputs]
