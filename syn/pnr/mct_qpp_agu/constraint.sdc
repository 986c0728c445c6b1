# QPP address unit as the decoder uses it (read, parity and write units), 320 MHz, units of ps
current_design mct_qpp_agu

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

# Budgets at the block boundary. A neighbour flop costs its clock-to-output and
# a wire (max at WC, min at BC without the wire), and a port that passes
# through logic of the neighbour gets a share of the period.
set flop_launch_max 150
set flop_launch_min 20
set flop_capture_max 100
set flop_capture_min 0
set light_share [expr {0.2 * $clk_period}]
set share [expr {0.4 * $clk_period}]

# Reset comes from the synchronizer flops in mct_top
set_input_delay -max $flop_launch_max -clock clk [get_ports rst_n]
set_input_delay -min $flop_launch_min -clock clk [get_ports rst_n]

# Job configuration and the half select are flops of iteration control and of
# the decoder's write side. The encoder seeds are tied off in the decoder.
set from_flops [get_ports {cfg_k* cfg_p* cfg_m* cfg_seed* cfg_interleave enc_pos0*
  enc_step0* enc_grow*}]
set_input_delay -max $flop_launch_max -clock clk $from_flops
set_input_delay -min $flop_launch_min -clock clk $from_flops

# Init and forward come from the sequencer's pass logic, which adds the
# unfenced engine count (a popcount of the fence mask) to the pass base and
# compares it with P
set from_sequencer [get_ports {cmd_init cmd_forward}]
set_input_delay -max $share -clock clk $from_sequencer
set_input_delay -min $flop_launch_min -clock clk $from_sequencer

# The write unit's load, backward step and load state come from the replay
# counter compare and the window FIFO's head select
set from_window [get_ports {cmd_load cmd_backward load_state*}]
set_input_delay -max $light_share -clock clk $from_window
set_input_delay -min $flop_launch_min -clock clk $from_window

# Rows and sub-block indices go straight into the s1 and w1 flops of the
# decoder, and the read state into the window FIFO
set_output_delay -max $flop_capture_max -clock clk [all_outputs]
set_output_delay -min $flop_capture_min -clock clk [all_outputs]
