# Worst setup slack at both corners, TNS at WC and worst hold slack at both corners, on the routed block
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics in $spef"
}
read_spef $spef
set_propagated_clock [all_clocks]

# The flow times nothing from an input without an input delay, nor into an output without
# an output delay or any other unconstrained endpoint, and says nothing of it, so such ports
# and endpoints are listed here and fail the block
set constrained [check_setup -verbose -no_input_delay -unconstrained_endpoints]
puts "ports and endpoints without delays [expr {$constrained ? 0 : 1}]"

puts "corner WC setup worst slack [format %.1f [sta::worst_slack -scene WC -max]]"
puts "corner WC setup tns [format %.1f [sta::total_negative_slack -scene WC -max]]"
puts "corner BC hold worst slack [format %.1f [sta::worst_slack -scene BC -min]]"
puts "corner BC setup worst slack [format %.1f [sta::worst_slack -scene BC -max]]"
puts "corner WC hold worst slack [format %.1f [sta::worst_slack -scene WC -min]]"

report_checks -path_delay max -scenes WC -format full_clock_expanded -digits 1
report_checks -path_delay min -scenes BC -format full_clock_expanded -digits 1
report_checks -path_delay max -scenes BC -format full_clock_expanded -digits 1
report_checks -path_delay min -scenes WC -format full_clock_expanded -digits 1
