set block [ord::get_db_block]
set site_width  [[[lindex [$block getRows] 0] getSite] getWidth]
set row_height  [[[lindex [$block getRows] 0] getSite] getHeight]
set core        [$block getCoreArea]
set core_left   [$core xMin]
set core_right  [$core xMax]
set core_bottom [$core yMin]
set core_top    [$core yMax]

# GAPS, in microns
set tile_gap     150.0 ;# between macros of a row, for the wires of the outer row
set row_channel  150.0 ;# between the two rows of a side
set edge_gap     5.0
set buffer_gap   45.0 ;# under each line buffer tile, for its pins
set slice_gap    1400.0 ;# between the halves of the two-slice build, for its ports

proc snap {value step} {
  return [expr {int(round(double($value) / $step)) * $step}]
}

proc place_at {inst x y orient} {
  global site_width row_height
  $inst setOrient $orient
  $inst setLocation [snap $x $site_width] [snap $y $row_height]
  $inst setPlacementStatus FIRM
}

# MACROS BY SLICE, BANK AND TILE
# The one-slice builds have no slice level in their names and count as slice 0.
set entries {}
set lru {}
set lines {}
foreach inst [$block getInsts] {
  set master [[$inst getMaster] getName]
  set name [$inst getName]
  set slice 0
  regexp {g_slice\\?\[([0-9]+)\\?\]} $name -> slice
  regexp {g_bank\\?\[([0-9]+)\\?\]} $name -> bank
  regexp {g_tile\\?\[([0-9]+)\\?\]} $name -> tile
  switch -glob $master {
    RM_IHPSG13_1P_*x64_* { dict set entries $slice $bank $tile $inst }
    RM_IHPSG13_1P_*x8_*  { dict set lru $slice $bank $inst }
    RM_IHPSG13_2P_64x32_* { dict set lines $slice $bank $tile $inst }
  }
}

set dbu [$block getDbUnitsPerMicron]
set gap     [expr {round($tile_gap * $dbu)}]
set channel [expr {round($row_channel * $dbu)}]
set edge    [expr {round($edge_gap * $dbu)}]
set between [expr {round($slice_gap * $dbu)}]

# SLICE REGIONS
# Each slice takes an equal share of the core width, slice 0 on the left, and is placed as the
# one-slice floorplan is. The split units are left to the placer.
set slices   [lsort -integer [dict keys $entries]]
set count    [llength $slices]
set region_w [expr {($core_right - $core_left - ($count - 1) * $between) / $count}]

# The two-slice build widens the channel under each line buffer tile. Its wires run east and west
# through the gaps of the stacks. 45 um left the router short of tracks at the stack edges, and 90 um
# left about 800 tracks for 1,000 nets between two tiles of slice 0's stack nearest the port strip.
if {$count > 1} {
  set buffer_gap 150.0
}

# FILTER ROWS
# A row holds the four entry tiles of one bank and its pseudo-LRU macro. Banks 0 and 1 lie under the
# top edge, 2 and 3 over the bottom edge, all with their pins towards the filter pipeline in the middle.
set sample  [dict get $entries 0 0 0]
set tile_w  [[$sample getMaster] getWidth]
set tile_h  [[$sample getMaster] getHeight]
set lru_w   [[[dict get $lru 0 0] getMaster] getWidth]
set row_w   [expr {4 * $tile_w + $lru_w + 4 * $gap}]

# bank: row bottom, orientation (R0 has the pins on the bottom edge)
set rows [dict create \
  0 [list [expr {$core_top - $edge - $tile_h}] R0] \
  1 [list [expr {$core_top - $edge - 2 * $tile_h - $channel}] R0] \
  2 [list [expr {$core_bottom + $edge + $tile_h + $channel}] MX] \
  3 [list [expr {$core_bottom + $edge}] MX]]

foreach slice $slices {
  set region_left [expr {$core_left + $slice * ($region_w + $between)}]
  set row_x [expr {$region_left + ($region_w - $row_w) / 2}]
  dict for {bank row} $rows {
    lassign $row y orient
    set x $row_x
    foreach tile {0 1 2 3} {
      place_at [dict get $entries $slice $bank $tile] $x $y $orient
      set x [expr {$x + $tile_w + $gap}]
    }
    place_at [dict get $lru $slice $bank] $x $y $orient
  }
}

# LINE BUFFER STACKS
set sample   [dict get $lines 0 0 0]
set line_w   [[$sample getMaster] getWidth]
set line_h   [[$sample getMaster] getHeight]
set pitch    [expr {$line_h + round($buffer_gap * $dbu)}]
set stack_h  [expr {5 * $pitch}]
set middle_y [expr {($core_bottom + $core_top) / 2}]

foreach slice $slices {
  set region_left [expr {$core_left + $slice * ($region_w + $between)}]
  foreach bank {0 1} {
    set x [expr {$region_left + $region_w * (1 + 2 * $bank) / 4 - $line_w / 2}]
    set y [expr {$middle_y - $stack_h / 2 + round($buffer_gap * $dbu)}]
    foreach tile {0 1 2 3 4} {
      place_at [dict get $lines $slice $bank $tile] $x $y R0
      set y [expr {$y + $pitch}]
    }
  }
}
