# Job setup of the context unit, 320 MHz, units of ps
current_design mct_desc_ctx_setup

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The job table offers the job at its setup pointer, which is a slot select
# on its descriptor flops and a compare of two pointers
mct_input_delay $light_share [get_ports {setup_start_valid setup_k* setup_f1* setup_f2*
  setup_ncb* setup_rv* setup_code* setup_increment*}]

# The ready and the result go into the job table's setup pointer and slot enables
mct_output_delay $share [all_outputs]
