# Time one module alone, with the blocks below it as timing models, and write
# its own timing model
#
# The module sees BUFx2 drivers on its inputs and the load that ABC assumes on
# its outputs, because its neighbours are not in this run.
set module $::env(UNIT_MODULE)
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
link_design $module
set sta_recovery_removal_checks_enabled 0

set clock_ports [get_ports -quiet clk]
if {[llength $clock_ports] > 0} {
  create_clock -name clk -period $::env(CLOCK_PERIOD) $clock_ports
}
set data_inputs [delete_from_list [all_inputs] [get_ports -quiet {clk rst_n}]]
set_driving_cell -lib_cell $::env(ABC_DRIVER_CELL) $data_inputs
set_load $::env(ABC_LOAD_IN_FF) [all_outputs]

# Own cells, and the modules below that come in as timing models
set models [dict create]
set model_instances {}
set cells 0
set area 0.0
set macros 0
proc walk {inst} {
  global cells area macros models model_instances
  set children [$inst child_iterator]
  while {[$children has_next]} {
    set child [$children next]
    if {[$child is_leaf]} {
      set libcell [$child liberty_cell]
      if {$libcell eq "NULL"} {
        error "no Liberty cell for [get_full_name $child]"
      }
      if {[string match mct_* [$libcell name]]} {
        dict incr models [$libcell name]
        lappend model_instances [list [get_full_name $child] [$libcell name]]
        continue
      }
      incr cells
      set area [expr {$area + [get_property $libcell area]}]
      if {[string match fake* [$libcell name]]} {
        incr macros
      }
    } else {
      walk $child
    }
  }
  $children finish
}
walk [sta::top_instance]
puts "== cells"
puts [join [list cells $module $cells [format %.3f $area] $macros] "\t"]
foreach model [lsort [dict keys $models]] {
  puts [join [list contains $module $model [dict get $models $model]] "\t"]
}
foreach pair [lsort -index 0 $model_instances] {
  puts [join [concat [list model $module] $pair] "\t"]
}

# Without port delays only register-to-register paths are timed, models
# included. Paths inside the models were timed with their own modules.
puts "== paths"
set ends {}
if {[llength $clock_ports] > 0} {
  set ends [find_timing_paths -path_delay max -group_path_count $paths_per_unit \
    -endpoint_path_count 1 -sort_by_slack]
}
if {[llength $ends] == 0} {
  puts [join [list unconstrained $module] "\t"]
}
foreach end $ends {
  if {[[get_property $end startpoint] is_top_level_port] || [[$end pin] is_top_level_port]} {
    error "port path in a unit without port delays"
  }
  puts [join [list path $module [format %.1f [get_property $end slack]] \
    [get_full_name [get_property $end startpoint]] \
    [get_full_name [get_property $end endpoint]]] "\t"]
}

# Failing endpoints
set failing {}
if {[llength $clock_ports] > 0} {
  foreach end [find_timing_paths -path_delay max -group_path_count 1000000 \
    -endpoint_path_count 1 -slack_max 0] {
    lappend failing [get_property $end slack]
  }
}
set tns 0.0
foreach slack $failing {
  set tns [expr {$tns + $slack}]
}
puts [join [list failing $module [llength $failing] [format %.1f $tns]] "\t"]

write_timing_model -library_name $module -cell_name $module $::env(MODEL)
puts "== end"
