# Job sequence of rate recovery, 320 MHz, units of ps
current_design mct_rr_job_seq

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The back job's flags are flops of rate recovery
mct_input_delay $flop_launch_max [get_ports {buffer_busy hout_back back_valid}]

# Jobs and aborts come from the context unit's job register and abort flags
mct_input_delay $light_share [get_ports {ctx_rr_job_valid ctx_rr_job* ctx_rr_abort*}]

# Pass ends, counts, errors and the quiet flag are status of the fetch,
# walk, fill and HARQ-out units, several of them ORed or gated on the way
mct_input_delay $share [get_ports {walk_done hout_done hout_taken* streams_quiet llr_issuing
  llr_error llr_error_next llr_reason* hin_error hin_reason* hout_error hout_reason*}]

# Job values, tables and pass commands go into the other units' control
# logic, and the ready and error into the context unit's handshake
mct_output_delay $share [all_outputs]
