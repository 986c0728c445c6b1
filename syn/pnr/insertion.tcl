# Clock insertion delay of a block after CTS, at each corner, placement parasitics
source $::env(SCRIPTS_DIR)/load.tcl
load_design 4_cts.odb 4_cts.sdc
estimate_parasitics -placement
set_propagated_clock [all_clocks]

foreach scene {WC BC} {
  puts "corner $scene"
  report_clock_latency -scenes $scene -digits 1
}
