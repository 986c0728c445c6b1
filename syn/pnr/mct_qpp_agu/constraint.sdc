# QPP address unit of one decoder segment (read, parity and write units), 320 MHz, units of ps
current_design mct_qpp_agu

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Job configuration, the half select and the lane base are flops of iteration
# control and of the write side, picked by the segment's owner. The owner is
# decoded from the context status flops and picks one of the contexts' values,
# and the lane base subtracts the owner's first segment from the unit's own.
set from_owner [get_ports {cfg_k* cfg_p* cfg_m* cfg_seed* cfg_interleave cfg_lane_base*
  cfg_code cfg_arp*}]
mct_input_delay $light_share $from_owner

# The encoder seeds are tied off in the decoder
mct_input_delay $flop_launch_max [get_ports {enc_pos0* enc_step0* enc_grow*}]

# Init and forward come from the sequencer's pass logic, which adds the
# unfenced engine count (a popcount of the fence mask) to the pass base and
# compares it with P, and are then gated by the segment's owner
mct_input_delay $share [get_ports {cmd_init cmd_forward}]

# The write unit's load, backward step and load state come from the replay
# counter compare and the window FIFO's head select of the owner, and the
# load state then passes a lane mux that takes the unit's slice at its lane base
mct_input_delay $share [get_ports {cmd_load cmd_backward load_state*}]

# Rows and sub-block indices go straight into the s1 and w1 flops of the
# decoder, and the read state into the window FIFO
mct_output_delay $flop_capture_max [all_outputs]
