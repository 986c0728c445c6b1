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

# Launch at flop clock pins and at the macro read clocks, capture at flop data
# pins and at the macro inputs that carry setup checks
set macro_cells [get_cells -hierarchical * -filter "ref_name =~ fake*"]
set launch_pins [concat [all_registers -clock_pins] \
  [get_pins -of_objects $macro_cells -filter "name == clk"] \
  [get_pins -of_objects $macro_cells -filter "name == rclk"]]
set capture_pins [concat [all_registers -data_pins] \
  [get_pins -of_objects $macro_cells -filter "direction == input && name !~ *clk"]]

set unit_pins [dict create]
foreach pin $capture_pins {
  dict lappend unit_pins [unit_of [$pin instance]] $pin
}

# One path group per unit by capture point, so that a single search gives
# every unit its worst paths. Paths to or from the ports stay in the default
# groups and are told apart by their ends.
foreach unit [lsort [dict keys $unit_pins]] {
  group_path -name $unit -from $launch_pins -to [dict get $unit_pins $unit]
}

puts "== paths"
set unit_ends [dict create]
foreach end [find_timing_paths -path_delay max -group_path_count $paths_per_unit \
  -endpoint_path_count 1 -sort_by_slack] {
  if {![[get_property $end startpoint] is_top_level_port] && ![[$end pin] is_top_level_port]} {
    dict lappend unit_ends [unit_of [[$end pin] instance]] $end
  }
}
set reg_wns ""
foreach unit [lsort [dict keys $unit_pins]] {
  if {![dict exists $unit_ends $unit]} {
    puts [join [list unconstrained $unit] "\t"]
    continue
  }
  set slack [get_property [lindex [dict get $unit_ends $unit] 0] slack]
  if {$reg_wns eq "" || $slack < $reg_wns} {
    set reg_wns $slack
  }
  foreach end [dict get $unit_ends $unit] {
    puts [join [list path $unit [format %.1f [get_property $end slack]] \
      [get_full_name [get_property $end startpoint]] \
      [get_full_name [get_property $end endpoint]]] "\t"]
  }
}

# Register-to-register totals from every failing endpoint of the unit groups.
# A new search frees the path ends of the last one, so keep numbers only.
set failing {}
foreach end [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -slack_max 0] {
  if {![[get_property $end startpoint] is_top_level_port] && ![[$end pin] is_top_level_port]} {
    lappend failing [get_property $end slack]
  }
}
set reg_tns 0.0
foreach slack $failing {
  set reg_tns [expr {$reg_tns + $slack}]
}

puts "== design"
puts [join [list reg_wns [format %.1f $reg_wns]] "\t"]
puts [join [list reg_tns [format %.1f $reg_tns]] "\t"]
puts [join [list reg_failing [llength $failing]] "\t"]
report_worst_slack -max -digits 1
report_tns -digits 1
puts "== end"
