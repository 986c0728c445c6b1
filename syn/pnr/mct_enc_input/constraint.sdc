# Input reads and bit stores of the encoder, 320 MHz, units of ps
current_design mct_enc_input

set clk_period 3125
create_clock -name clk -period $clk_period [get_ports clk]

source $::env(MCT_ROOT)/syn/pnr/budgets.tcl

# Reset comes from the synchronizer flops in mct_top
mct_input_delay $flop_launch_max [get_ports rst_n]

# The store selects are the encoder's stage pointer flops, the byte word is
# the trellis stage's word counter, and the request ready is the inverted busy
# flop of the DMA's read splitter
set from_flops [get_ports {start_store read_store nat_word* dma_enc_in_req_ready}]
mct_input_delay $flop_launch_max $from_flops

# Start comes from the encoder's stage flags, address and K are table flops
# behind the stage pointer's select, and the abort is the context unit's abort
# flop picked by the job's slot
set from_table [get_ports {start start_addr* start_k* job_abort}]
mct_input_delay $light_share $from_table

# Each bank word is ORed together from the QPP positions of the lanes whose
# low bits name that bank
mct_input_delay $light_share [get_ports bank_word*]

# Read beats leave the DMA's read buffer
set from_dma [get_ports {dma_enc_in_valid dma_enc_in_data* dma_enc_in_last dma_enc_in_resp*}]
mct_input_delay $light_share $from_dma

# Store bytes and bank bits go straight into the trellis stage's read flops
set to_trellis [get_ports {nat_byte* bank_bit*}]
mct_output_delay $flop_capture_max $to_trellis

# The requests enter the DMA's read splitter, and busy and the done flags the
# encoder's stage flags, before a flop
set to_logic [get_ports {enc_dma_in_* busy done*}]
mct_output_delay $share $to_logic
