# Input reads and bit stores of the encoder, 320 MHz, units of ps
current_design mct_enc_input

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

# The store selects are the encoder's stage pointer flops, the byte word is
# the trellis stage's word counter, and the request ready is the inverted busy
# flop of the DMA's read splitter
set from_flops [get_ports {start_store read_store nat_word* dma_enc_in_req_ready}]
set_input_delay -max $flop_launch_max -clock clk $from_flops
set_input_delay -min $flop_launch_min -clock clk $from_flops

# Start comes from the encoder's stage flags, address and K are table flops
# behind the stage pointer's select, and the abort is the context unit's abort
# flop picked by the job's slot
set from_table [get_ports {start start_addr* start_k* job_abort}]
set_input_delay -max $light_share -clock clk $from_table
set_input_delay -min $flop_launch_min -clock clk $from_table

# Each bank word is ORed together from the QPP positions of the lanes whose
# low bits name that bank
set_input_delay -max $light_share -clock clk [get_ports bank_word*]
set_input_delay -min $flop_launch_min -clock clk [get_ports bank_word*]

# Read beats leave the DMA's read buffer
set from_dma [get_ports {dma_enc_in_valid dma_enc_in_data* dma_enc_in_last dma_enc_in_resp*}]
set_input_delay -max $light_share -clock clk $from_dma
set_input_delay -min $flop_launch_min -clock clk $from_dma

# Store bytes and bank bits go straight into the trellis stage's read flops
set to_trellis [get_ports {nat_byte* bank_bit*}]
set_output_delay -max $flop_capture_max -clock clk $to_trellis
set_output_delay -min $flop_capture_min -clock clk $to_trellis

# The requests enter the DMA's read splitter, and busy and the done flags the
# encoder's stage flags, before a flop
set to_logic [get_ports {enc_dma_in_* busy done*}]
set_output_delay -max $share -clock clk $to_logic
set_output_delay -min $flop_capture_min -clock clk $to_logic
