# Cells, area and worst register-to-register paths per unit, synthesized netlist
#
# Every record is one tab-separated line that report.py parses. Before placement
# we time data pins only, because the reset tree is not buffered yet, so the
# recovery and removal checks on the asynchronous resets are switched off.
set results $::env(RESULTS_DIR)
set paths_per_unit $::env(PATHS_PER_UNIT)

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $results/1_2_yosys.v
link_design mct_top
read_sdc $results/1_synth.sdc
set sta_recovery_removal_checks_enabled 0

# Units are the children of the top and of the decoder. Flops left at either
# level after flattening count as that level's own logic.
proc unit_of {inst} {
  set path {}
  while {$inst ne "NULL" && [$inst parent] ne "NULL"} {
    set path [linsert $path 0 [get_name $inst]]
    set inst [$inst parent]
  }
  if {[llength $path] <= 1} {
    return "(top)"
  }
  set first [lindex $path 0]
  if {$first eq "u_decoder"} {
    if {[llength $path] <= 2} {
      return "u_decoder/(own)"
    }
    return "u_decoder/[lindex $path 1]"
  }
  return $first
}

proc dict_value {dictionary key default} {
  if {[dict exists $dictionary $key]} {
    return [dict get $dictionary $key]
  }
  return $default
}

proc walk {inst} {
  global cells area macros
  set children [$inst child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      set libcell [$child liberty_cell]
      if {$libcell eq "NULL"} {
        error "no Liberty cell for [get_full_name $child]"
      }
      set child_unit [unit_of $child]
      dict incr cells $child_unit
      set cell_area [get_property $libcell area]
      dict set area $child_unit [expr {[dict_value $area $child_unit 0.0] + $cell_area}]
      if {[string match fake* [$libcell name]]} {
        dict incr macros $child_unit
      }
    } else {
      walk $child
    }
  }
  $children finish
}

set cells [dict create]
set area [dict create]
set macros [dict create]
walk [sta::top_instance]

puts "== units"
foreach unit [lsort [dict keys $cells]] {
  puts [join [list unit $unit [dict get $cells $unit] \
    [format %.3f [dict get $area $unit]] [dict_value $macros $unit 0]] "\t"]
}

# Launch at flop and macro clock pins, capture at flop data pins and at the
# macro inputs that carry setup checks
set macro_cells [get_cells -hierarchical * -filter "ref_name =~ fake*"]
set launch_pins [concat [all_registers -clock_pins] \
  [get_pins -of_objects $macro_cells -filter "direction == input && name =~ *clk*"]]
set capture_pins [concat [all_registers -data_pins] \
  [get_pins -of_objects $macro_cells -filter "direction == input && name !~ *clk*"]]

set unit_pins [dict create]
foreach pin $capture_pins {
  dict lappend unit_pins [unit_of [$pin instance]] $pin
}

puts "== paths"
foreach unit [lsort [dict keys $unit_pins]] {
  set ends [find_timing_paths -path_delay max -from $launch_pins \
    -to [dict get $unit_pins $unit] -group_path_count $paths_per_unit \
    -endpoint_path_count 1 -sort_by_slack]
  if {[llength $ends] == 0} {
    puts [join [list unconstrained $unit] "\t"]
  }
  foreach end $ends {
    puts [join [list path $unit [format %.1f [get_property $end slack]] \
      [get_full_name [get_property $end startpoint]] \
      [get_full_name [get_property $end endpoint]]] "\t"]
  }
}

# Register-to-register totals from every failing endpoint
set failing [find_timing_paths -path_delay max -from $launch_pins -to $capture_pins \
  -group_path_count 1000000 -endpoint_path_count 1 -slack_max 0]
set reg_tns 0.0
foreach end $failing {
  set reg_tns [expr {$reg_tns + [get_property $end slack]}]
}
set reg_worst [find_timing_paths -path_delay max -from $launch_pins -to $capture_pins \
  -group_path_count 1 -endpoint_path_count 1]

puts "== design"
puts [join [list reg_wns [format %.1f [get_property [lindex $reg_worst 0] slack]]] "\t"]
puts [join [list reg_tns [format %.1f $reg_tns]] "\t"]
puts [join [list reg_failing [llength $failing]] "\t"]
report_worst_slack -max -digits 1
report_tns -digits 1
puts "== end"
