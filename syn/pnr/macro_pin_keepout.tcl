# M5 KEEPOUT OVER THE PIN COLUMN OF EACH MACRO
# The register file pins are small M4 squares on one edge, and the 128 x 64 file has its
# 0.096 um wide M4 supply rails only 0.024 um inside that edge, where wide metal needs
# 0.072 um. A via dropped from M5 onto a pin, with its enclosure and the patch for minimum
# area, reaches into that gap, so M5 is blocked over the pins and the router enters each
# pin straight along its M4 track from outside the macro.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set m5 [[ord::get_db_tech] findLayer M5]
set outside [expr {round(0.05 * $dbu)}]
set inside [expr {round(0.2 * $dbu)}]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }

  # Pin column
  set left {}
  set right {}
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$iterm getBBox]
    if {$left eq "" || [$box xMin] < $left} {
      set left [$box xMin]
    }
    if {$right eq "" || [$box xMax] > $right} {
      set right [$box xMax]
    }
  }
  if {$left eq ""} {
    continue
  }

  # Keepout from just outside the pin edge to a little inside the macro
  set box [$inst getBBox]
  if {$left - [$box xMin] < [$box xMax] - $right} {
    set x0 [expr {$left - $outside}]
    set x1 [expr {$right + $inside}]
  } else {
    set x0 [expr {$left - $inside}]
    set x1 [expr {$right + $outside}]
  }
  odb::dbObstruction_create $block $m5 $x0 [$box yMin] $x1 [$box yMax]
}
