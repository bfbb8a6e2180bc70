# M5 blockage over the macro pin strips
# The macros' M4 signal pins are 24 nm long and end 24 nm short of their own
# M4 supply stripes. A via dropped from M5 onto such a pin has an M4
# enclosure that reaches across that gap, so M5 is blocked over the pins and
# up to the macro's M4 obstruction. The router then reaches each pin along
# M4 from outside the macro.
set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set depth [ord::microns_to_dbu 0.1]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set left 0
  set right 0
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set pin [$iterm getBBox]
    if {[$pin xMin] == [$box xMin]} {
      incr left
    } elseif {[$pin xMax] == [$box xMax]} {
      incr right
    }
  }
  if {$left > 0} {
    odb::dbObstruction_create $block $m5 [$box xMin] [$box yMin] \
      [expr {[$box xMin] + $depth}] [$box yMax]
  }
  if {$right > 0} {
    odb::dbObstruction_create $block $m5 [expr {[$box xMax] - $depth}] [$box yMin] \
      [$box xMax] [$box yMax]
  }
}
