# Port budgets shared by the block SDCs, units of ps

# Clock insertion delay of a neighbour block, one figure per corner
#
# Port delays are measured from the ideal clock edge, but the neighbour's
# flops hang on the same clock tree as ours and launch or capture one
# insertion delay after that edge. The figures are the smallest network
# latency of the QPP address unit after CTS (insertion.tcl on its 4_cts.odb,
# placement parasitics), which came out at 161 to 208 ps at WC and 105 to
# 140 ps at BC. The encoder's setup stage gave 131 to 167 and 71 to 95 ps, and
# the SISO engine's tree reaches 240 to 380 ps at WC. The smallest figure of a
# mid-sized block is the safe side for hold.
#
# The WC figure goes into the -max delays, which setup at WC depends on, and
# the BC figure into the -min delays, which hold at BC depends on. The flow
# reads one SDC for both corners, so the hold check at WC also sees the BC
# figure and pads input paths by the difference.
set clock_insertion_wc 160
set clock_insertion_bc 105

# A block whose own tree is far deeper than these figures pads every input
# for hold (the DMA master's is 360 to 539 ps at WC and 264 to 393 ps at BC).
# Its config.mk can then give its own smallest latencies after CTS, which is
# what its neighbours would see once the top-level tree balances them.
if {[info exists ::env(MCT_CLOCK_INSERTION_WC)]} {
  set clock_insertion_wc $::env(MCT_CLOCK_INSERTION_WC)
  set clock_insertion_bc $::env(MCT_CLOCK_INSERTION_BC)
}

# A neighbour flop costs its clock-to-output and a wire (max at WC, min at BC
# without the wire), and a port that passes through logic of the neighbour
# gets a share of the period
set flop_launch_max 150
set flop_launch_min 20
set flop_capture_max 100
set flop_capture_min 0
set light_share [expr {0.2 * $clk_period}]
set share [expr {0.4 * $clk_period}]

# Input arriving max_delay after the neighbour's clock, at the earliest one
# flop's clock-to-output after it
proc mct_input_delay {max_delay ports} {
  global clock_insertion_wc clock_insertion_bc flop_launch_min
  set_input_delay -max [expr {$clock_insertion_wc + $max_delay}] -clock clk $ports
  set_input_delay -min [expr {$clock_insertion_bc + $flop_launch_min}] -clock clk $ports
}

# Output that the neighbour needs max_delay before its clock edge, and that
# must hold until that edge
proc mct_output_delay {max_delay ports} {
  global clock_insertion_wc clock_insertion_bc flop_capture_min
  set_output_delay -max [expr {$max_delay - $clock_insertion_wc}] -clock clk $ports
  set_output_delay -min [expr {$flop_capture_min - $clock_insertion_bc}] -clock clk $ports
}
