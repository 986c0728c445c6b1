# Per-queue completion statistics of the register file, 320 MHz, units of ps
current_design mct_regs_stats

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The written record's valid gates two flops of the completion writer, and
# its queue, record and code are flops there
mct_input_delay $light_share [get_ports done_valid]
mct_input_delay $flop_launch_max [get_ports {done_queue* done_record* done_code}]

# Snapshot and clear come from a QSTAT_CTRL write, an APB access decoded by
# the register file. The read queue and word are the address decode.
mct_input_delay $share [get_ports {snapshot* clear*}]
mct_input_delay $light_share [get_ports {read_queue* read_word*}]

# The snapshot read goes into the register file's read multiplexer
mct_output_delay $share [get_ports read_data*]
