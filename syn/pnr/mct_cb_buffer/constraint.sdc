# Code block buffer between rate recovery and the decoder, 320 MHz, units of ps
current_design mct_cb_buffer

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# Bank and tail writes leave the output flops of rate recovery's deinterleaver
set from_rate_recovery [get_ports {rr_cb_wr_en* rr_cb_wr_addr* rr_cb_wr_data*
  rr_cb_tail_wr_en rr_cb_tail_wr_slot* rr_cb_tail_wr_data*}]
mct_input_delay $flop_launch_max $from_rate_recovery

# The decoder adds the region base of the bank's segment, picked by the
# segment's owner, to the word flop of stage 2, and gates the parity enables
# with the owner's half
mct_input_delay $share [get_ports {dec_cb_rd_en* dec_cb_rd_addr*}]

# The tail slot is a priority pick among the contexts' slot fields, and the
# release is the head of iteration control's order queue, a flop picked by
# the head pointer
mct_input_delay $light_share [get_ports {dec_cb_tail_rd_slot* dec_cb_release_valid
  dec_cb_release_words*}]

# The allocation request is the waiting job's word count, picked by the hand
# slot, and its valid also looks at that slot's sent and abort flags
mct_input_delay $light_share [get_ports {ctx_cb_alloc_valid ctx_cb_alloc_words*}]

# Bank data pass the decoder's parity select and read networks, and the tails
# the clamps and two metric steps of the tail units, before a flop
mct_output_delay $share [get_ports {cb_dec_rd_data* cb_dec_tail_rd_data*}]

# The ready moves the context unit's hand pointer and enables its base and
# job flops in the same cycle, and the base goes straight into those flops
mct_output_delay $share [get_ports cb_ctx_alloc_ready]
mct_output_delay $flop_capture_max [get_ports cb_ctx_alloc_base*]
