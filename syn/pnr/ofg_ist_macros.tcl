# ============================================================================
# ofg_ist_macros.tcl
# Register file stacks and pin channels of ofg_ist
# ============================================================================

# Every register file of ofg_ist is placed here, so the macro placer finds no
# unfixed macro and is skipped. The macros stand in stacks of eight tiles, four
# below a horizontal street through the middle of the core and four above it.
# Stacks alternate between MY and R0, so that each pin channel has a stack on
# either side with both pin edges facing it, and the other stacks stand back
# to back. A channel holds one tile column of both map ways, the quantizer
# tables or sixteen rows of one slot-state tile column, so the write data and
# read mux of the tiles in it stay in the rows between their pins.

# ----------------------------------------------------------------------------
# Grid helpers
# ----------------------------------------------------------------------------
# grid holds the site width and row height, the row origin, the pin layer
# track origin and pitch and the offset of the lowest pin, all in DBU
proc ofg_ist_snap_x {grid x} {
  dict with grid {
    set sites [expr {round(double($x - $row_x) / $site_width)}]
    return [expr {$row_x + $sites * $site_width}]
  }
}

# lowest row boundary at or above y whose pins fall on tracks
proc ofg_ist_snap_y {grid y} {
  dict with grid {
    set rows [expr {int(ceil(double($y - $row_y) / $row_height))}]
    for {set step 0} {$step < $track_pitch} {incr step} {
      set candidate [expr {$row_y + ($rows + $step) * $row_height}]
      if {($candidate + $pin_offset - $track_y) % $track_pitch == 0} {
        return $candidate
      }
    }
  }
  error "ofg_ist_macros.tcl: no row boundary near $y puts the pins on tracks"
}

proc ofg_ist_tile_count {tiles_name memory axis} {
  upvar 1 $tiles_name tiles
  set count 0
  foreach key [array names tiles] {
    lassign [split $key ,] name tile_row tile_column
    if {$name eq $memory} {
      set index [expr {$axis eq "row" ? $tile_row : $tile_column}]
      set count [expr {max($count, $index + 1)}]
    }
  }
  return $count
}

# takes a tile out of the array, so that a tile left over shows at the end
proc ofg_ist_tile {tiles_name memory tile_row tile_column} {
  upvar 1 $tiles_name tiles
  if {![info exists tiles($memory,$tile_row,$tile_column)]} {
    error "ofg_ist_macros.tcl: no tile $tile_row,$tile_column in $memory"
  }
  set inst $tiles($memory,$tile_row,$tile_column)
  unset tiles($memory,$tile_row,$tile_column)
  return $inst
}

# ----------------------------------------------------------------------------
# Floorplan
# ----------------------------------------------------------------------------
# The placement runs in a procedure so that it leaves no variable behind in
# the macro placement step.
proc ofg_ist_place_macros {} {
  set rows_per_stack 8

  # a side margin takes a quarter of a channel
  set margin_share 0.25

  # design and grids
  set block [ord::get_db_block]
  set core [$block getCoreArea]
  set dbu [$block getDbUnitsPerMicron]

  set row [lindex [$block getRows] 0]
  set site [$row getSite]
  set site_width [$site getWidth]
  set row_height [$site getHeight]
  set row_origin_x [lindex [$row getOrigin] 0]
  set row_origin_y [lindex [$row getOrigin] 1]

  set macros {}
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] isBlock]} {
      lappend macros $inst
    }
  }
  if {[llength $macros] == 0} {
    error "ofg_ist_macros.tcl: no macro found"
  }

  set master [[lindex $macros 0] getMaster]
  set macro_width [$master getWidth]
  set macro_height [$master getHeight]
  foreach inst $macros {
    if {[[$inst getMaster] getName] ne [$master getName]} {
      error "ofg_ist_macros.tcl: [$inst getName] is not a [$master getName]"
    }
  }

  # Signal pins sit on one layer at a fixed pitch, so aligning the lowest one
  # with a routing track aligns them all.
  set pin_layer ""
  set pin_offset ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] ne "SIGNAL"} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set centre [expr {([$box yMin] + [$box yMax]) / 2}]
        if {$pin_offset eq "" || $centre < $pin_offset} {
          set pin_offset $centre
          set pin_layer [$box getTechLayer]
        }
      }
    }
  }
  set track_grid [$block findTrackGrid $pin_layer]
  set track_ys [$track_grid getGridY]
  set track_origin [lindex $track_ys 0]
  set track_pitch [expr {[lindex $track_ys 1] - $track_origin}]
  set grid [dict create site_width $site_width row_height $row_height \
    row_x $row_origin_x row_y $row_origin_y track_y $track_origin \
    track_pitch $track_pitch pin_offset $pin_offset]

  # tiles(memory,row,column) holds the instance of each tile
  array set tiles {}
  foreach inst $macros {
    set name [string map {\\ ""} [$inst getName]]
    if {![regexp {^(.+)\.u_macro\.g_tiles\.g_row\[(\d+)\]\.g_column\[(\d+)\]\.u_ram$} \
            $name -> memory tile_row tile_column]} {
      error "ofg_ist_macros.tcl: $name is not a tile of a known memory"
    }
    set tiles($memory,$tile_row,$tile_column) $inst
  }

  # Stacks are listed left to right, and stacks 2k and 2k+1 face channel k.
  # Each stack lists its tiles from the bottom.
  set stacks {}

  # map, one channel per tile column with way 0 left and way 1 right
  set map_columns [ofg_ist_tile_count tiles u_map.u_way0 column]
  set map_rows [ofg_ist_tile_count tiles u_map.u_way0 row]
  for {set column 0} {$column < $map_columns} {incr column} {
    foreach way {u_map.u_way0 u_map.u_way1} {
      set stack {}
      for {set tile_row 0} {$tile_row < $map_rows} {incr tile_row} {
        lappend stack [ofg_ist_tile tiles $way $tile_row $column]
      }
      lappend stacks $stack
    }
  }

  # quantizer tables, column 0 left and column 1 right
  set tables {}
  foreach key [array names tiles "u_calc.g_quant*"] {
    lappend tables [lindex [split $key ,] 0]
  }
  set tables [lsort -dictionary -unique $tables]
  set table_columns [ofg_ist_tile_count tiles [lindex $tables 0] column]
  for {set column 0} {$column < $table_columns} {incr column} {
    set stack {}
    foreach table $tables {
      lappend stack [ofg_ist_tile tiles $table 0 $column]
    }
    lappend stacks $stack
  }

  # slot state, two channels per tile column
  set state_columns [ofg_ist_tile_count tiles u_calc.u_state column]
  set state_rows [ofg_ist_tile_count tiles u_calc.u_state row]
  for {set column 0} {$column < $state_columns} {incr column} {
    for {set first 0} {$first < $state_rows} {incr first $rows_per_stack} {
      set stack {}
      for {set tile_row $first} {$tile_row < min($first + $rows_per_stack, $state_rows)} \
          {incr tile_row} {
        lappend stack [ofg_ist_tile tiles u_calc.u_state $tile_row $column]
      }
      lappend stacks $stack
    }
  }

  if {[array size tiles] > 0} {
    error "ofg_ist_macros.tcl: tiles left without a stack: [array names tiles]"
  }
  if {[llength $stacks] % 2 != 0} {
    error "ofg_ist_macros.tcl: [llength $stacks] stacks do not pair up on channels"
  }
  foreach stack $stacks {
    if {[llength $stack] > $rows_per_stack} {
      error "ofg_ist_macros.tcl: a stack of [llength $stack] tiles is too tall"
    }
  }

  # channel and street sizes
  set core_width [expr {[$core xMax] - [$core xMin]}]
  set core_height [expr {[$core yMax] - [$core yMin]}]
  set stack_count [llength $stacks]
  set channel_count [expr {$stack_count / 2}]

  set spare_x [expr {$core_width - $stack_count * $macro_width}]
  set channel [expr {$spare_x / ($channel_count + 2 * $margin_share)}]
  set margin [expr {$channel * $margin_share}]

  # Tiles in a half stack abut, so their height must keep the pins on tracks.
  set pitch [expr {int(ceil(double($macro_height) / $track_pitch)) * $track_pitch}]
  set half [expr {$rows_per_stack / 2}]
  set spare_y [expr {$core_height - $rows_per_stack * $pitch}]
  if {$spare_x <= 0 || $spare_y <= 0} {
    error "ofg_ist_macros.tcl: the core is too small for $stack_count stacks"
  }

  # street of half the spare height, margins of a quarter
  set lower_base [ofg_ist_snap_y $grid [expr {[$core yMin] + $spare_y / 4}]]
  set upper_base [ofg_ist_snap_y $grid [expr {$lower_base + $half * $pitch + $spare_y / 2}]]

  # stacks
  set x [expr {[$core xMin] + $margin}]
  for {set index 0} {$index < $stack_count} {incr index} {
    set stack [lindex $stacks $index]

    # The second stack of a back-to-back pair abuts the first one exactly.
    if {$index == 0 || $index % 2 == 1} {
      set x [ofg_ist_snap_x $grid $x]
    }
    set orient [expr {$index % 2 == 0 ? "MY" : "R0"}]

    # a short stack is centred on the street
    set first_slot [expr {($rows_per_stack - [llength $stack]) / 2}]
    set slot $first_slot
    foreach inst $stack {
      if {$slot < $half} {
        set y [expr {$lower_base + $slot * $pitch}]
      } else {
        set y [expr {$upper_base + ($slot - $half) * $pitch}]
      }
      $inst setOrient $orient
      $inst setLocation $x $y
      $inst setPlacementStatus FIRM
      incr slot
    }

    set x [expr {$x + $macro_width}]
    if {$index % 2 == 0} {
      set x [expr {$x + $channel}]
    }
  }

  # checks
  foreach inst $macros {
    set box [$inst getBBox]
    if {[$box xMin] < [$core xMin] || [$box xMax] > [$core xMax] ||
        [$box yMin] < [$core yMin] || [$box yMax] > [$core yMax]} {
      error "ofg_ist_macros.tcl: [$inst getName] lies outside the core"
    }
  }

  puts [format "ofg_ist_macros.tcl: %d macros in %d stacks, %d channels of %.2f um,\
    side margins %.2f um, street %.2f um" \
    [llength $macros] $stack_count $channel_count [expr {double($channel) / $dbu}] \
    [expr {double($margin) / $dbu}] \
    [expr {double($upper_base - $lower_base - $half * $pitch) / $dbu}]]
}

ofg_ist_place_macros
