# ==============================================================================
# macro_place.tcl : register files in rows, pins facing a channel
# ==============================================================================

# The register files have every signal pin on the left edge, on M4, 48 nm from
# their own M4 supply stripes. The router reached pins from M5 straight above,
# and the M4 patch of that via touched the stripes. Each macro is therefore
# placed unflipped with a channel on its pin side, half an M5 pitch off the
# M5 tracks, and M5 is blocked over the pin edge, so every pin is reached
# along M4 from the channel.
set macro_channel 10.0
set pin_offset    0.024
set pin_block_lx  0.020
set pin_block_ux  0.100

# Origins on a 2.16 um grid put every pin on an M4 track and the macro on a
# row boundary
set macro_grid 2.16

# ------------------------------------------------------------------------------
# Macros in name order, left to right, then row above row
# ------------------------------------------------------------------------------
set block   [ord::get_db_block]
set microns [$block getDbUnitsPerMicron]
set core    [$block getCoreArea]
set core_lx [expr {double([$core xMin]) / $microns}]
set core_ly [expr {double([$core yMin]) / $microns}]
set core_ux [expr {double([$core xMax]) / $microns}]
set core_uy [expr {double([$core yMax]) / $microns}]
set m5      [[ord::get_db_tech] findLayer M5]

proc snap_up {value grid} {
  return [expr {ceil($value / $grid - 1e-9) * $grid}]
}

proc dbu {value} {
  return [expr {round($value * [[ord::get_db_block] getDbUnitsPerMicron])}]
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

set x [snap_up [expr {$core_lx + $macro_channel}] $macro_grid]
set y [snap_up [expr {$core_ly + 2.0}] $macro_grid]
set row_height 0.0
foreach entry [lsort -dictionary -index 0 $macros] {
  lassign $entry name inst
  set width  [expr {double([[$inst getMaster] getWidth]) / $microns}]
  set height [expr {double([[$inst getMaster] getHeight]) / $microns}]

  if {$x + $width > $core_ux - 2.0} {
    set x [snap_up [expr {$core_lx + $macro_channel}] $macro_grid]
    set y [snap_up [expr {$y + $row_height + $macro_channel}] $macro_grid]
    set row_height 0.0
  }
  if {$y + $height > $core_uy - 2.0} {
    error "macro_place: $name does not fit in the core"
  }

  set pin_x [expr {$x + $pin_offset}]
  place_macro -macro_name $name -location [list $pin_x $y] -orientation R0 -exact
  odb::dbObstruction_create $block $m5 [dbu [expr {$pin_x + $pin_block_lx}]] [dbu $y] \
    [dbu [expr {$pin_x + $pin_block_ux}]] [dbu [expr {$y + $height}]]

  set x [snap_up [expr {$x + $width + $macro_channel}] $macro_grid]
  set row_height [expr {max($row_height, $height)}]
}
