# Interleaver matrices of the encoder, 320 MHz, units of ps
current_design mct_enc_matrix

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Row writes are the staging stage's output flops
set from_staging [get_ports {row_wr_valid row_wr_row* row_wr_data*}]
mct_input_delay $flop_launch_max $from_staging

# Every read select is a walk flop of the selection stage
set from_select [get_ports {rd_col* low_col* line_stream* line_row*}]
mct_input_delay $flop_launch_max $from_select

# Column data go through the selection stage's row shift and port placement,
# and row data through the duo-binary keep select, before a flop
mct_output_delay $share [get_ports {rd_data* low_data*}]
mct_output_delay $light_share [get_ports line_data*]
