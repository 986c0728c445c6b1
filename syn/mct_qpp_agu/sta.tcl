# Worst setup slack between flops, at the ports and over every path
set results $::env(RESULTS_DIR)

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design mct_qpp_agu
read_sdc $results/1_2_yosys.sdc

puts "== register to register"
report_checks -path_delay max -from [all_registers -clock_pins] \
  -to [all_registers -data_pins] -format full -digits 1

puts "== inputs to registers"
report_checks -path_delay max -from [all_inputs] -to [all_registers -data_pins] \
  -format full -digits 1

puts "== registers to outputs"
report_checks -path_delay max -to [all_outputs] -format full -digits 1

puts "== every path"
report_checks -path_delay max -format end -digits 1
report_worst_slack -max -digits 1
report_tns -digits 1
