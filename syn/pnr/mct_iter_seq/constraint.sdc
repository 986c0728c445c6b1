# Sequencer of one block context in iteration control, 320 MHz, units of ps
current_design mct_iter_seq

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The block's configuration and half select are flops of its context
mct_input_delay $flop_launch_max [get_ports {cfg_p* cfg_windows* cfg_last_r4* half}]

# Abort is an OR of two flops, and the first-iteration flags compare the
# iteration count
mct_input_delay $light_share [get_ports {abort no_apr zero_bnd}]

# Start decodes the context's state with its abort, fence and verdict terms,
# and the unfenced count decodes the group from its size and counts its
# engines outside the fence mask
mct_input_delay $share [get_ports {start unfenced_count*}]

# Issue and the address commands are gated by segment ownership in the
# decoder before its s1 flops and the address units' seed logic. Busy and
# done feed the context's next-state logic.
mct_output_delay $share [all_outputs]
