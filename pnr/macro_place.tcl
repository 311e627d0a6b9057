# =============================================================================
# macro_place.tcl : macros in back-to-back pairs beside pin channels
# =============================================================================

# The fakeram7 and fakeregfile macros carry every signal pin on M4 along one
# long edge, at about seven pins a micron. Packed by the macro placer with
# their halos only, two such edges can face each other across a few microns,
# where the router cannot reach the pins. The macros are therefore placed
# here in rows of pairs, back to back at twice the halo, and every pin edge
# faces a channel of pin_channel microns. The macros are fixed, so the macro
# placer that follows leaves them alone.

set pin_channel 12.0
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# A pin edge of more than wide_pins signal pins (fakeram7_256x256 has 523 on
# 84 um) floods a 12 um channel, and rows of such pairs stacked at the
# bottom of the core leave all their nets to cross the rows above. Such
# designs get channels widened in proportion to the pin count, and the rows
# spread over the whole core with the spare width and height shared out.
set wide_pins 256

set block [ord::get_db_block]
set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros $inst
  }
}

# Side of the signal pins, left or right, in orientation R0
proc macro_pin_side {master} {
  set width [$master getWidth]
  set left 0
  set right 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box xMax] <= $width / 4} {
          incr left
        } elseif {[$box xMin] >= 3 * $width / 4} {
          incr right
        } else {
          return mixed
        }
      }
    }
  }
  if {$left > 0 && $right == 0} {
    return left
  }
  if {$right > 0 && $left == 0} {
    return right
  }
  return mixed
}

# Signal pin shapes of a macro, all on its one pin edge
proc macro_pin_count {master} {
  set count 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] eq "SIGNAL"} {
      incr count [llength [$mterm getMPins]]
    }
  }
  return $count
}

# Column of the tile array in the instance name, so one bit slice stays together
proc macro_slice {inst} {
  if {[regexp {g_col\\?\[([0-9]+)\\?\]} [$inst getName] -> slice]} {
    return $slice
  }
  return 0
}

proc snap {value origin step} {
  return [expr {$origin + int(ceil(double($value - $origin) / $step)) * $step}]
}

# Placement of one macro with its bounding box at (x, y)
proc place_at {inst x y orient} {
  $inst setOrient $orient
  $inst setLocation $x $y
  set box [$inst getBBox]
  $inst setLocation [expr {2 * $x - [$box xMin]}] [expr {2 * $y - [$box yMin]}]
  $inst setPlacementStatus FIRM
}

# Bank index in a macro's instance name, or empty
proc macro_bank {inst} {
  if {[regexp {g_bank\\?\[([0-9]+)\\?\]} [$inst getName] -> bank]} {
    return $bank
  }
  return ""
}

# Pairs of insts in rows over the region from (x0, y0) to (x1, y1), the
# spare width and height shared out. Returns the count of rows.
proc place_spread {insts x0 y0 x1 y1 channel halo_x halo_y} {
  set region_dx [expr {$x1 - $x0}]
  set region_dy [expr {$y1 - $y0}]
  set gap [ord::microns_to_dbu [expr {2 * $halo_x}]]
  set row_gap [ord::microns_to_dbu [expr {2 * $halo_y}]]
  set site [ord::microns_to_dbu 0.054]
  set track [ord::microns_to_dbu 0.048]

  # Tallest first, then by bit slice and name
  set order [lsort -command {apply {{a b} {
    set height [expr {[[$b getMaster] getHeight] - [[$a getMaster] getHeight]}]
    if {$height != 0} {
      return $height
    }
    set slice [expr {[macro_slice $a] - [macro_slice $b]}]
    if {$slice != 0} {
      return $slice
    }
    return [string compare -nocase [$a getName] [$b getName]]
  }}} $insts]

  # Pairs into rows, each row with its width and height
  set rows {}
  set row {}
  set row_width $channel
  set row_height 0
  for {set index 0} {$index < [llength $order]} {incr index 2} {
    set pair [lrange $order $index [expr {$index + 1}]]
    set width 0
    set height 0
    foreach inst $pair {
      set width [expr {$width + [[$inst getMaster] getWidth]}]
      set height [expr {max($height, [[$inst getMaster] getHeight])}]
    }
    if {[llength $pair] == 2} {
      set width [expr {$width + $gap}]
    }
    if {[llength $row] > 0 && $row_width + $width + $channel > $region_dx} {
      lappend rows [list $row $row_width $row_height]
      set row {}
      set row_width $channel
      set row_height 0
    }
    lappend row $pair
    set row_width [expr {$row_width + $width + $channel}]
    set row_height [expr {max($row_height, $height)}]
  }
  lappend rows [list $row $row_width $row_height]

  # Spare height shared between the rows and the core edges
  set rows_height 0
  foreach entry $rows {
    set rows_height [expr {$rows_height + [lindex $entry 2]}]
  }
  set spare_height [expr {$region_dy - $rows_height - 2 * [ord::microns_to_dbu $halo_y]}]
  set row_space [expr {$spare_height / ([llength $rows] + 1)}]
  if {$row_space < $row_gap} {
    error "macro_place.tcl: the macros do not fit the core in pairs"
  }

  set y [expr {$y0 + [ord::microns_to_dbu $halo_y] + $row_space}]
  foreach entry $rows {
    lassign $entry row row_width row_height
    if {$row_width > $region_dx} {
      error "macro_place.tcl: a macro pair does not fit the core width"
    }
    set y [snap $y 0 $track]

    # Spare width shared between the channels of the row
    set row_channel [expr {$channel + ($region_dx - $row_width) / ([llength $row] + 1)}]
    set x [expr {$x0 + $row_channel}]
    foreach pair $row {
      lassign $pair first second
      set x [snap $x $x0 $site]

      # Pins of the first macro face left, of the second right
      set first_side [macro_pin_side [$first getMaster]]
      place_at $first $x $y [expr {$first_side eq "left" ? "R0" : "MY"}]
      set x [expr {$x + [[$first getMaster] getWidth]}]
      if {$second ne ""} {
        set second_x [snap [expr {$x + $gap}] $x0 $site]
        set second_side [macro_pin_side [$second getMaster]]
        place_at $second $second_x $y [expr {$second_side eq "left" ? "MY" : "R0"}]
        set x [expr {$second_x + [[$second getMaster] getWidth]}]
      }
      set x [expr {$x + $row_channel}]
    }
    set y [expr {$y + $row_height + $row_space}]
  }
  return [llength $rows]
}

set sides {}
foreach inst $macros {
  lappend sides [macro_pin_side [$inst getMaster]]
}

set most_pins 0
foreach inst $macros {
  set most_pins [expr {max($most_pins, [macro_pin_count [$inst getMaster]])}]
}

if {[llength $macros] == 0 || [lsearch -exact $sides mixed] >= 0} {
  puts "macro_place.tcl: pins not on one vertical edge, left to the macro placer"
} elseif {$most_pins > $wide_pins} {
  set core [$block getCoreArea]
  set channel [ord::microns_to_dbu [expr {$pin_channel * $most_pins / double($wide_pins)}]]

  # Where every macro sits in a numbered bank (g_bank[N] in its name), each
  # bank gets a region of its own in a grid over the core. The tile rows of
  # a bank share their read multiplexers and parity tree, which cross the
  # core when the tiles are spread, and miss the clock by far.
  set banks {}
  foreach inst $macros {
    set bank [macro_bank $inst]
    if {$bank eq ""} {
      set banks {}
      break
    }
    dict lappend banks $bank $inst
  }

  if {[dict size $banks] > 1} {
    set names [lsort -integer [dict keys $banks]]
    set columns [expr {int(ceil(sqrt([llength $names])))}]
    set grid_rows [expr {int(ceil([llength $names] / double($columns)))}]
    set region_width [expr {[$core dx] / $columns}]
    set region_height [expr {[$core dy] / $grid_rows}]
    set rows_placed 0
    foreach bank $names {
      set index [lsearch -exact $names $bank]
      set x0 [expr {[$core xMin] + ($index % $columns) * $region_width}]
      set y0 [expr {[$core yMin] + ($index / $columns) * $region_height}]
      incr rows_placed [place_spread [dict get $banks $bank] $x0 $y0 \
        [expr {$x0 + $region_width}] [expr {$y0 + $region_height}] $channel $halo_x $halo_y]
    }
    puts "macro_place.tcl: [llength $macros] macros placed in pairs, [llength $names] bank\
      regions, $rows_placed rows, channels of [ord::dbu_to_microns $channel] um or more"
  } else {
    set rows_placed [place_spread $macros [$core xMin] [$core yMin] [$core xMax] [$core yMax] \
      $channel $halo_x $halo_y]
    puts "macro_place.tcl: [llength $macros] macros placed in pairs, $rows_placed rows,\
      channels of [ord::dbu_to_microns $channel] um or more"
  }
} else {
  set core [$block getCoreArea]
  set channel [ord::microns_to_dbu $pin_channel]
  set gap [ord::microns_to_dbu [expr {2 * $halo_x}]]
  set row_gap [ord::microns_to_dbu [expr {2 * $halo_y}]]
  set site [ord::microns_to_dbu 0.054]
  set track [ord::microns_to_dbu 0.048]

  # Tallest first, so each row holds macros of like height
  set order [lsort -command {apply {{a b} {
    expr {[[$b getMaster] getHeight] - [[$a getMaster] getHeight]}
  }}} $macros]

  set x [expr {[$core xMin] + $channel}]
  set y [snap [expr {[$core yMin] + [ord::microns_to_dbu $halo_y]}] 0 $track]
  set row_height 0
  for {set index 0} {$index < [llength $order]} {incr index 2} {
    set first [lindex $order $index]
    set second [lindex $order [expr {$index + 1}]]
    set width [[$first getMaster] getWidth]
    set height [[$first getMaster] getHeight]
    if {$second ne ""} {
      set width [expr {$width + $gap + [[$second getMaster] getWidth]}]
      set height [expr {max($height, [[$second getMaster] getHeight])}]
    }

    # New row when the pair and its right channel pass the core
    if {$x + $width + $channel > [$core xMax]} {
      set x [expr {[$core xMin] + $channel}]
      set y [snap [expr {$y + $row_height + $row_gap}] 0 $track]
      set row_height 0
    }
    if {$y + $height > [$core yMax]} {
      error "macro_place.tcl: the macros do not fit the core in pairs"
    }
    set x [snap $x [$core xMin] $site]

    # Pins of the first macro face left, of the second right
    set first_side [macro_pin_side [$first getMaster]]
    place_at $first $x $y [expr {$first_side eq "left" ? "R0" : "MY"}]
    if {$second ne ""} {
      set second_x [snap [expr {$x + [[$first getMaster] getWidth] + $gap}] [$core xMin] $site]
      set second_side [macro_pin_side [$second getMaster]]
      place_at $second $second_x $y [expr {$second_side eq "left" ? "MY" : "R0"}]
    }

    set x [expr {$x + $width + $channel}]
    set row_height [expr {max($row_height, $height)}]
  }
  puts "macro_place.tcl: [llength $macros] macros placed in pairs"
}
