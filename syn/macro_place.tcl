# macros in columns at the left and right edges of the core, with their pin edge turned to the
# core and every pin on an M4 track

# the pins of the asap7 macros are 0.024 um squares on M4 at the macro's left edge, 0.060 um above
# its origin and then every 0.144 um, and the macro's M4 blockage starts 0.076 um behind them. A
# via on a pin breaks the 0.072 um spacing to that wide blockage, so each pin is centred between
# two M5 tracks, where no via fits, and the router reaches it along its M4 track from outside.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m4 [[ord::get_db_tech] findLayer M4]
set m5 [[ord::get_db_tech] findLayer M5]
set rows_m4 [[$block findTrackGrid $m4] getGridY]
set columns_m5 [[$block findTrackGrid $m5] getGridX]
set track_y [expr {[lindex $rows_m4 0] / double($dbu)}]
set pitch_y [expr {([lindex $rows_m4 1] - [lindex $rows_m4 0]) / double($dbu)}]
set track_x [expr {[lindex $columns_m5 0] / double($dbu)}]
set pitch_x [expr {([lindex $columns_m5 1] - [lindex $columns_m5 0]) / double($dbu)}]

set pin_y 0.060
set pin_x 0.012
set between [expr {$track_x + $pitch_x / 2.0}]
set margin 2.0
set gap 2.0
set channel 6.0

# lowest value at or above low that is on a grid of pitch through base
proc on_grid {low base pitch} {
  return [expr {$base + ceil(($low - $base) / $pitch - 1e-6) * $pitch}]
}

set core [$block getCoreArea]
set core_lx [expr {[$core xMin] / double($dbu)}]
set core_ly [expr {[$core yMin] / double($dbu)}]
set core_ux [expr {[$core xMax] / double($dbu)}]
set core_uy [expr {[$core yMax] / double($dbu)}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

# left columns are mirrored (MY), so that their pins face right; right columns stay R0
set edge(left) [expr {$core_lx + $margin}]
set edge(right) [expr {$core_ux - $margin}]
set next_y(left) [expr {$core_ly + $margin}]
set next_y(right) [expr {$core_ly + $margin}]
set widest(left) 0
set widest(right) 0
set side left
foreach entry [lsort -dictionary -index 0 $macros] {
  set inst [lindex $entry 1]
  set width [expr {[[$inst getMaster] getWidth] / double($dbu)}]
  set height [expr {[[$inst getMaster] getHeight] / double($dbu)}]

  # a full column moves inward by its width and a routing channel
  if {$next_y($side) + $height > $core_uy - $margin} {
    if {$side eq "left"} {
      set edge(left) [expr {$edge(left) + $widest(left) + $channel}]
    } else {
      set edge(right) [expr {$edge(right) - $widest(right) - $channel}]
    }
    set next_y($side) [expr {$core_ly + $margin}]
    set widest($side) 0
  }

  set y [expr {[on_grid [expr {$next_y($side) + $pin_y}] $track_y $pitch_y] - $pin_y}]
  if {$side eq "left"} {
    set x [expr {[on_grid [expr {$edge(left) + $width - $pin_x}] $between $pitch_x] - $width + $pin_x}]
    set orientation MY
  } else {
    set x [expr {[on_grid [expr {$edge(right) - $width + $pin_x}] $between $pitch_x] - $pin_x}]
    if {$x + $width > $edge(right)} {
      set x [expr {$x - $pitch_x}]
    }
    set orientation R0
  }
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation $orientation -exact
  $inst setPlacementStatus FIRM
  puts "macro [$inst getName] at $x $y $orientation"

  set next_y($side) [expr {$y + $height + $gap}]
  if {$width > $widest($side)} {
    set widest($side) $width
  }
  set side [expr {$side eq "left" ? "right" : "left"}]
}

if {$edge(left) + $widest(left) + $channel > $edge(right) - $widest(right)} {
  error "the macros do not fit in the core"
}
