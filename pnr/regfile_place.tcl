# register files in columns along the left and right core edges, pin edge towards the core centre

# all 212 signal pins of fakeregfile_128x64 sit on one 33.6 um M4 edge, one every 0.144 um. Two such
# edges facing each other across a narrow channel, or an edge at the core boundary, leave the router
# too little room, so every pin edge gets the open core in front of it instead.
set regfile_back_space 1.0
set regfile_column_pitch 20.0
set regfile_min_gap 3.0

proc regfile_pins_on_left {master} {
  set sum 0
  set count 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    set box [$mterm getBBox]
    incr sum [expr {([$box xMin] + [$box xMax]) / 2}]
    incr count
  }
  return [expr {$count > 0 && $sum / $count < [$master getWidth] / 2}]
}

proc regfile_pin_box {master} {
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        return $box
      }
    }
  }
  return ""
}

proc regfile_snap {coordinate tracks} {
  if {[llength $tracks] < 2} {
    return 0
  }
  set origin [lindex $tracks 0]
  set step [expr {[lindex $tracks 1] - $origin}]
  set offset [expr {($coordinate - $origin) % $step}]
  if {$offset > $step / 2} {
    set offset [expr {$offset - $step}]
  }
  return $offset
}

set block [ord::get_db_block]
set core [$block getCoreArea]
set macros [list]
foreach inst [$block getInsts] {
  if {[[$inst getMaster] getType] eq "BLOCK"} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

if {[llength $macros] > 0} {
  set master [[lindex $macros 0 1] getMaster]
  set width [$master getWidth]
  set height [$master getHeight]
  set core_height [expr {[$core yMax] - [$core yMin]}]
  set min_gap [ord::microns_to_dbu $regfile_min_gap]
  set per_column [expr {max(1, $core_height / ($height + $min_gap))}]
  set per_side [expr {([llength $macros] + 1) / 2}]
  set rows [expr {min($per_column, $per_side)}]
  set gap [expr {($core_height - $rows * $height) / $rows}]
  set back_space [ord::microns_to_dbu $regfile_back_space]
  set column_pitch [expr {$width + [ord::microns_to_dbu $regfile_column_pitch]}]
  set pins_left [regfile_pins_on_left $master]
  set pin_box [regfile_pin_box $master]

  # the pin layer's tracks for y, those of the layer above for the pins' outer edge in x
  set x_tracks {}
  set y_tracks {}
  if {$pin_box ne ""} {
    set pin_layer [$pin_box getTechLayer]
    set y_tracks [[$block findTrackGrid $pin_layer] getGridY]
    set via_layer [[$pin_layer getUpperLayer] getUpperLayer]
    set x_tracks [[$block findTrackGrid $via_layer] getGridX]
  }

  set index 0
  foreach entry $macros {
    set inst [lindex $entry 1]
    set side [expr {$index < $per_side ? "left" : "right"}]
    set slot [expr {$side eq "left" ? $index : $index - $per_side}]
    set column [expr {$slot / $rows}]
    set row [expr {$slot % $rows}]

    # the left column turns its pins to the right, the right column to the left
    if {$side eq "left"} {
      set x [expr {[$core xMin] + $back_space + $column * $column_pitch}]
      set orientation [expr {$pins_left ? "MY" : "R0"}]
    } else {
      set x [expr {[$core xMax] - $back_space - $width - $column * $column_pitch}]
      set orientation [expr {$pins_left ? "R0" : "MY"}]
    }
    set y [expr {[$core yMin] + $gap / 2 + $row * ($height + $gap)}]

    # a via on a track along the pins' inner edge reaches the macro's own M4 supply pins 0.024 um
    # further in, so the outer edge is put on a track and the inner edge falls between two
    if {$pin_box ne ""} {
      if {$orientation eq "R0"} {
        set edge [expr {$x + ($pins_left ? [$pin_box xMin] : [$pin_box xMax])}]
      } else {
        set edge [expr {$x + $width - ($pins_left ? [$pin_box xMin] : [$pin_box xMax])}]
      }
      set x [expr {$x - [regfile_snap $edge $x_tracks]}]
      set y [expr {$y - [regfile_snap [expr {$y + ([$pin_box yMin] + [$pin_box yMax]) / 2}] $y_tracks]}]
    }

    place_macro -macro_name [$inst getName] \
      -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]] \
      -orientation $orientation -exact
    incr index
  }
}
