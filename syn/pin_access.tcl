# no via on M5 just inside a macro's pin edge

# the M5 track just inside the pin edge lets the router drop a via beside the pin, and its M4
# pad then breaks the spacing to the macro's VDD and VSS straps, which start 0.048 um inside,
# and to its M4 blockage at 0.1 um. An M5 blockage over that strip leaves only the track
# outside the macro, from which the pin is reached along M4.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m5 [[ord::get_db_tech] findLayer M5]
set near [expr {round(0.024 * $dbu)}]
set far [expr {round(0.124 * $dbu)}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  switch [$inst getOrient] {
    R0 {
      set x1 [expr {[$box xMin] + $near}]
      set x2 [expr {[$box xMin] + $far}]
    }
    MY {
      set x1 [expr {[$box xMax] - $far}]
      set x2 [expr {[$box xMax] - $near}]
    }
    default {
      error "macro [$inst getName] is turned [$inst getOrient], and its pin edge is not known"
    }
  }
  odb::dbObstruction_create $block $m5 $x1 [$box yMin] $x2 [$box yMax]
}
