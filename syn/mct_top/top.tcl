# Time the paths between units on the top and decoder netlists, with every unit
# replaced by the timing model that unit.tcl wrote for it
set paths_per_unit $::env(PATHS_PER_UNIT)

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
foreach model $::env(MODELS) {
  read_liberty $model
}
foreach netlist $::env(NETLISTS) {
  read_verilog $netlist
}
link_design mct_top
read_sdc $::env(SDC_FILE)
set sta_recovery_removal_checks_enabled 0

proc is_model {inst} {
  if {![$inst is_leaf]} {
    return 0
  }
  set libcell [$inst liberty_cell]
  return [expr {$libcell ne "NULL" && [string match mct_* [$libcell name]]}]
}

# Units are the children of the top and of the decoder, and the cells left
# at either level are that level's own logic
proc unit_of {inst} {
  set chain {}
  while {$inst ne "NULL" && [$inst parent] ne "NULL"} {
    set chain [linsert $chain 0 $inst]
    set inst [$inst parent]
  }
  if {[llength $chain] == 0} {
    return "(port)"
  }
  set first [lindex $chain 0]
  if {[get_name $first] eq "u_decoder"} {
    if {[llength $chain] == 1} {
      return "(top)"
    }
    set second [lindex $chain 1]
    if {[llength $chain] == 2 && ![is_model $second]} {
      return "u_decoder/(own)"
    }
    return "u_decoder/[get_name $second]"
  }
  if {[llength $chain] == 1 && ![is_model $first]} {
    return "(top)"
  }
  return [get_name $first]
}

proc dict_value {dictionary key default} {
  if {[dict exists $dictionary $key]} {
    return [dict get $dictionary $key]
  }
  return $default
}

proc pin_unit {pin} {
  if {[$pin is_top_level_port]} {
    return "(port)"
  }
  return [unit_of [$pin instance]]
}

# Units and the module each one is an instance of
set cells [dict create]
set area [dict create]
puts "== instances"
proc walk {inst} {
  global cells area
  set children [$inst child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      set libcell [$child liberty_cell]
      if {$libcell eq "NULL"} {
        error "no Liberty cell for [get_full_name $child]"
      }
      set unit [unit_of $child]
      if {[is_model $child]} {
        puts [join [list instance $unit [$libcell name]] "\t"]
      } else {
        dict incr cells $unit
        dict set area $unit [expr {[dict_value $area $unit 0.0] + [get_property $libcell area]}]
      }
    } else {
      walk $child
    }
  }
  $children finish
}
walk [sta::top_instance]
foreach unit [lsort [dict keys $cells]] {
  puts [join [list own $unit [dict get $cells $unit] [format %.3f [dict get $area $unit]]] "\t"]
}

# Every endpoint's worst path, sorted into paths inside the own logic, paths
# between units and paths from or to the ports
puts "== paths"
set inner [dict create]
set cross_failing 0
set cross_tns 0.0
set cross_count 0
foreach end [find_timing_paths -path_delay max -group_path_count 1000000 \
  -endpoint_path_count 1 -sort_by_slack] {
  set from [pin_unit [get_property $end startpoint]]
  set to [pin_unit [$end pin]]
  set slack [get_property $end slack]
  if {$from eq "(port)" || $to eq "(port)"} {
    continue
  }
  set line [list [format %.1f $slack] [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]]]
  if {$from eq $to && ($to eq "(top)" || $to eq "u_decoder/(own)")} {
    if {[llength [dict_value $inner $to {}]] < $paths_per_unit} {
      dict lappend inner $to $line
      puts [join [concat [list path $to] $line] "\t"]
    }
  } else {
    if {$cross_count < $paths_per_unit * 4} {
      puts [join [concat [list cross $from $to] $line] "\t"]
    }
    incr cross_count
    if {$slack < 0} {
      incr cross_failing
      set cross_tns [expr {$cross_tns + $slack}]
    }
  }
}
puts [join [list cross_failing $cross_failing [format %.1f $cross_tns]] "\t"]

puts "== design"
report_worst_slack -max -digits 1
report_tns -digits 1
puts "== end"
