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
set stripe_space [expr {round(0.072 * $dbu)}]

# Supply stripes on M5, which block the layer already
set stripes {}
foreach net [$block getNets] {
  if {[$net getSigType] ni {POWER GROUND}} {
    continue
  }
  foreach swire [$net getSWires] {
    foreach wire [$swire getWires] {
      if {[$wire isVia] || [$wire getTechLayer] ne $m5} {
        continue
      }
      lappend stripes [list [$wire xMin] [$wire yMin] [$wire xMax] [$wire yMax]]
    }
  }
}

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
  set y0 [$box yMin]
  set y1 [$box yMax]
  if {$left - [$box xMin] < [$box xMax] - $right} {
    set spans [list [list [expr {$left - $outside}] [expr {$right + $inside}]]]
  } else {
    set spans [list [list [expr {$left - $inside}] [expr {$right + $outside}]]]
  }

  # Stripes that cross the keepout are cut out of it with the spacing of wide metal, as no
  # wire could use that room anyway.
  foreach stripe $stripes {
    lassign $stripe sx0 sy0 sx1 sy1
    set sx0 [expr {$sx0 - $stripe_space}]
    set sx1 [expr {$sx1 + $stripe_space}]
    if {$sy1 <= $y0 || $sy0 >= $y1} {
      continue
    }
    set kept {}
    foreach span $spans {
      lassign $span x0 x1
      if {$sx1 <= $x0 || $sx0 >= $x1} {
        lappend kept $span
        continue
      }
      if {$sx0 > $x0} {
        lappend kept [list $x0 $sx0]
      }
      if {$sx1 < $x1} {
        lappend kept [list $sx1 $x1]
      }
    }
    set spans $kept
  }

  foreach span $spans {
    lassign $span x0 x1
    odb::dbObstruction_create $block $m5 $x0 $y0 $x1 $y1
  }
}
