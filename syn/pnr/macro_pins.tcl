# Via keep-outs at macro pins

# The register-file macros leave a strip of M4 open along the edge that holds their pins, and
# their supply stripes reach into it. A via dropped into the strip from M5 needs a metal patch on
# M4 for its minimum area, and the patch comes too near the stripes. Bar the via layer above M4
# over the whole strip, so the router enters these pins on M4 from outside the macro.
set block [ord::get_db_block]
set closed 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set width [$master getWidth]

  foreach obs [$master getObstructions] {
    set layer [$obs getTechLayer]
    if {[$layer getRoutingLevel] == 0 || ([$obs xMin] == 0 && [$obs xMax] == $width)} {
      continue
    }

    # Find the edges that hold signal pins, in the macro's own frame
    set left_pins 0
    set right_pins 0
    foreach mterm [$master getMTerms] {
      if {[$mterm getSigType] in {POWER GROUND}} {
        continue
      }
      foreach mpin [$mterm getMPins] {
        foreach box [$mpin getGeometry] {
          if {[$box getTechLayer] ne $layer} {
            continue
          }
          if {[$box xMin] == 0} {
            set left_pins 1
          } elseif {[$box xMax] == $width} {
            set right_pins 1
          }
        }
      }
    }
    set strips {}
    if {$left_pins && [$obs xMin] > 0} {
      lappend strips [list 0 [$obs xMin]]
    }
    if {$right_pins && [$obs xMax] < $width} {
      lappend strips [list [$obs xMax] $width]
    }

    # Place each strip by the macro's orientation; the macro placer keeps macros upright
    set bbox [$inst getBBox]
    foreach strip $strips {
      lassign $strip x0 x1
      switch [$inst getOrient] {
        R0 - MX {
          set lo $x0
          set hi $x1
        }
        MY - R180 {
          set lo [expr {$width - $x1}]
          set hi [expr {$width - $x0}]
        }
        default {
          error "macro [$inst getName] has orientation [$inst getOrient]"
        }
      }
      odb::dbObstruction_create $block [$layer getUpperLayer] [expr {[$bbox xMin] + $lo}] \
        [$bbox yMin] [expr {[$bbox xMin] + $hi}] [$bbox yMax]
      incr closed
    }
  }
}
puts "macro pins: $closed pin strips closed to vias"
