# Bank macros in back-to-back pairs with their pins on the outer edges

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_x [expr {[$core xMin] / double($dbu)}]
set core_y [expr {[$core yMin] / double($dbu)}]
set core_width [expr {[$core dx] / double($dbu)}]
set core_height [expr {[$core dy] / double($dbu)}]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# Sorting by name keeps the tiles of one bank side by side
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]
set count [llength $macros]
set master [[lindex $macros 0 1] getMaster]
set macro_width [expr {[$master getWidth] / double($dbu)}]
set macro_height [expr {[$master getHeight] / double($dbu)}]
set pair_width [expr {2 * $macro_width + 2 * $halo_x}]

# Pick the row count that leaves the widest channels for the cells, which
# must fit beside the pins to keep clock and data buffers short
set best_rows 0
set best_channel -1
for {set rows 1} {$rows <= $count / 2} {incr rows} {
  set pairs [expr {($count + 2 * $rows - 1) / (2 * $rows)}]
  set channel_x [expr {$core_width / $pairs - $pair_width - 2 * $halo_x}]
  set channel_y [expr {$core_height / $rows - $macro_height - 2 * $halo_y}]
  set channel [expr {min($channel_x, $channel_y)}]
  if {$channel > $best_channel} {
    set best_channel $channel
    set best_rows $rows
  }
}
if {$best_channel < 2} {
  error "no room for cells between the [llength $macros] bank macros"
}
set rows $best_rows
set pairs [expr {($count + 2 * $rows - 1) / (2 * $rows)}]
set pitch_x [expr {$core_width / $pairs}]
set pitch_y [expr {$core_height / $rows}]
puts "bank macros in $rows rows of $pairs pairs, channels of [format %.1f $best_channel] um"

# The LEF pins sit on the left edge, so the right macro of a pair is mirrored
set index 0
foreach entry $macros {
  set pair [expr {$index / 2}]
  set column [expr {$pair % $pairs}]
  set row [expr {$pair / $pairs}]
  set x [expr {$core_x + ($column + 0.5) * $pitch_x - $pair_width / 2}]
  set orientation R0
  if {$index % 2} {
    set x [expr {$x + $macro_width + 2 * $halo_x}]
    set orientation MY
  }
  set y [expr {$core_y + ($row + 0.5) * $pitch_y - $macro_height / 2}]
  place_macro -macro_name [lindex $entry 0] -location [list $x $y] -orientation $orientation
  incr index
}

# Halo blockages, which the macro placer would otherwise have made
foreach entry $macros {
  set box [[lindex $entry 1] getBBox]
  odb::dbBlockage_create $block \
    [expr {[$box xMin] - round($halo_x * $dbu)}] [expr {[$box yMin] - round($halo_y * $dbu)}] \
    [expr {[$box xMax] + round($halo_x * $dbu)}] [expr {[$box yMax] + round($halo_y * $dbu)}]
}
