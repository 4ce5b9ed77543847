# register files in columns along the left and right core edges, pin edge towards the core centre

# all 212 signal pins of fakeregfile_128x64 sit on one 33.6 um M4 edge, one every 0.144 um, so two
# such edges facing each other across a narrow channel, or an edge at the core boundary, leave the
# router too little room; every pin edge gets the open core in front of it instead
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

# pin layer's track grid, so that the pins land on tracks
proc regfile_snap_y {block master y} {
  set pin_layer ""
  set pin_y 0
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [$box getTechLayer]
        set pin_y [expr {([$box yMin] + [$box yMax]) / 2}]
        break
      }
      break
    }
    break
  }
  if {$pin_layer eq ""} {
    return $y
  }
  set grid [$block findTrackGrid $pin_layer]
  set tracks [$grid getGridY]
  if {[llength $tracks] < 2} {
    return $y
  }
  set origin [lindex $tracks 0]
  set step [expr {[lindex $tracks 1] - $origin}]
  set offset [expr {($y + $pin_y - $origin) % $step}]
  return [expr {$y - $offset}]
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
    set y [regfile_snap_y $block $master $y]

    place_macro -macro_name [$inst getName] \
      -location [list [ord::dbu_to_microns $x] [ord::dbu_to_microns $y]] \
      -orientation $orientation -exact
    incr index
  }
}
