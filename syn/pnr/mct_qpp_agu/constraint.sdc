# QPP address unit as the decoder uses it (read, parity and write units), 320 MHz, units of ps
current_design mct_qpp_agu

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Job configuration and the half select are flops of iteration control and of
# the decoder's write side. The encoder seeds are tied off in the decoder.
set from_flops [get_ports {cfg_k* cfg_p* cfg_m* cfg_seed* cfg_interleave cfg_code
  cfg_arp* enc_pos0* enc_step0* enc_grow*}]
mct_input_delay $flop_launch_max $from_flops

# Init and forward come from the sequencer's pass logic, which adds the
# unfenced engine count (a popcount of the fence mask) to the pass base and
# compares it with P
set from_sequencer [get_ports {cmd_init cmd_forward}]
mct_input_delay $share $from_sequencer

# The write unit's load, backward step and load state come from the replay
# counter compare and the window FIFO's head select
set from_window [get_ports {cmd_load cmd_backward load_state*}]
mct_input_delay $light_share $from_window

# Rows and sub-block indices go straight into the s1 and w1 flops of the
# decoder, and the read state into the window FIFO
mct_output_delay $flop_capture_max [all_outputs]
