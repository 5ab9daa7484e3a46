# ============================================================================
# output_chains.tcl
# Registers and buffers of tight outputs placed at their pins
# ============================================================================

# An output whose budget leaves the unit less than this much of the cycle
# (ps) gets its register chain at the pin
set chain_budget_limit 400.0

# Chains stand in lanes along the edge, the first this far inside the core
# (um). A chain is placed no further along the edge than chain_shift from its
# pin, or it goes to a deeper lane.
set chain_inset 1.0
set chain_shift 2.0
set chain_lanes 24

set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set die [$block getDieArea]
set row_height [[[lindex [$block getRows] 0] getSite] getHeight]
set site_width [[[lindex [$block getRows] 0] getSite] getWidth]

# ----------------------------------------------------------------------------
# Netlist helpers
# ----------------------------------------------------------------------------
proc chain_driver {net} {
  foreach iterm [$net getITerms] {
    if {[$iterm isOutputSignal]} {
      return $iterm
    }
  }
  return ""
}

# Input pins and ports that a net drives
proc chain_load_count {net} {
  set loads [expr {[llength [$net getBTerms]]}]
  foreach iterm [$net getITerms] {
    if {[$iterm isInputSignal]} {
      incr loads
    }
  }
  return $loads
}

proc chain_signal_pins {inst direction} {
  set pins {}
  foreach iterm [$inst getITerms] {
    if {$direction eq "input" && [$iterm isInputSignal] ||
        $direction eq "output" && [$iterm isOutputSignal]} {
      lappend pins $iterm
    }
  }
  return $pins
}

proc chain_movable {inst} {
  return [expr {[$inst getPlacementStatus] eq "PLACED" && ![$inst isBlock]}]
}

# Buffers, inverters and delay cells: one input, one output, no state
proc chain_repeater {inst} {
  set master [$inst getMaster]
  return [expr {![$master isSequential] &&
                [llength [chain_signal_pins $inst input]] == 1 &&
                [llength [chain_signal_pins $inst output]] == 1}]
}

# Gates that feed nothing but the register, directly or through each other
# (an enable or clear mux of two or three levels). The register loads that
# are not in the chain start the search, and any load outside the register
# and these gates ends it empty.
set chain_gate_limit 4

proc chain_private_gates {register loads limit} {
  set gates {}
  set pending $loads
  while {[llength $pending] > 0} {
    set pending [lassign $pending iterm]
    set gate [$iterm getInst]
    if {$gate eq $register || $gate in $gates} {
      continue
    }
    if {[[$gate getMaster] isSequential] || ![chain_movable $gate] ||
        [llength $gates] == $limit} {
      return {}
    }
    lappend gates $gate
    foreach output [chain_signal_pins $gate output] {
      set net [$output getNet]
      if {$net eq "NULL" || [llength [$net getBTerms]] > 0} {
        return {}
      }
      foreach sink [$net getITerms] {
        if {[$sink isInputSignal]} {
          lappend pending $sink
        }
      }
    }
  }
  return $gates
}

# ----------------------------------------------------------------------------
# Ports with a tight output budget
# ----------------------------------------------------------------------------
# The budget is read from the constraints through the timing path to each
# output, as the clock period less its maximum output delay.
set output_count [llength [all_outputs]]
set path_ends [find_timing_paths -path_delay max -to [all_outputs] \
                 -group_path_count [expr {$output_count + 1}] -endpoint_path_count 1]

set tight_ports {}
foreach path_end $path_ends {
  if {![$path_end is_output_delay]} {
    continue
  }
  set period [sta::Clock_period [$path_end target_clk]]
  set left [sta::time_sta_ui [expr {$period - [$path_end margin]}]]
  if {$left < $chain_budget_limit} {
    lappend tight_ports [get_full_name [$path_end pin]]
  }
}
if {[llength $tight_ports] == 0} {
  error "output_chains.tcl: no output leaves the unit less than $chain_budget_limit ps"
}

# ----------------------------------------------------------------------------
# Chains back from each port
# ----------------------------------------------------------------------------
# A chain takes every repeater back from the port while each net on the way
# has one load. The register at its head comes too when its outputs drive
# only the chain and gates that feed nothing but the register itself, and
# those gates come with it. A register or gate with other loads stays where it
# is, and so does the chain after it. Its buffers alone at the pin would leave
# the weaker head to drive the long wire, which repair buffers better than a
# fixed placement does.
set chains {}
set kept {}
array unset taken
foreach port_name [lsort -dictionary $tight_ports] {
  set bterm [$block findBTerm $port_name]
  set net [$bterm getNet]
  set cells {}
  while {$net ne "NULL" && [chain_load_count $net] == 1} {
    set driver [chain_driver $net]
    if {$driver eq "" || ![chain_repeater [$driver getInst]]} {
      break
    }
    set inst [$driver getInst]
    if {![chain_movable $inst] || [info exists taken([$inst getName])]} {
      break
    }
    lappend cells $inst
    set net [[lindex [chain_signal_pins $inst input] 0] getNet]
  }

  # Register at the head, with its own feedback gates
  set driver [expr {$net eq "NULL" ? "" : [chain_driver $net]}]
  set register [expr {$driver eq "" ? "" : [$driver getInst]}]
  if {$register eq "" || ![[$register getMaster] isSequential] ||
      ![chain_movable $register] || [info exists taken([$register getName])]} {
    lappend kept [list $port_name [expr {$register eq "" ? "none" : [$register getName]}] \
                    "is not a register that can move"]
    continue
  }
  set chain_load [expr {[llength $cells] > 0 ? [lindex $cells end] : $bterm}]
  set others {}
  set outside 0
  foreach output [chain_signal_pins $register output] {
    set output_net [$output getNet]
    if {$output_net eq "NULL"} {
      continue
    }
    foreach port [$output_net getBTerms] {
      if {$port ne $chain_load} {
        set outside 1
      }
    }
    foreach sink [$output_net getITerms] {
      if {[$sink isInputSignal] && [$sink getInst] ne $chain_load} {
        lappend others $sink
      }
    }
  }
  set gates [chain_private_gates $register $others $chain_gate_limit]
  if {$outside || ([llength $others] > 0 && [llength $gates] == 0)} {
    lappend kept [list $port_name [$register getName] "has other loads"]
    continue
  }

  lappend cells $register {*}$gates
  foreach inst $cells {
    set taken([$inst getName]) 1
  }
  lappend chains [list $bterm $cells]
}

# ----------------------------------------------------------------------------
# Macro keepouts
# ----------------------------------------------------------------------------
set keepouts {}
foreach inst [$block getInsts] {
  if {![$inst isBlock]} {
    continue
  }
  set box [$inst getBBox]
  set halo [$inst getHalo]
  set margin [expr {$halo eq "NULL" ? 0 : max([$halo xMin], [$halo yMin])}]
  lappend keepouts [list [expr {[$box xMin] - $margin}] [expr {[$box yMin] - $margin}] \
                      [expr {[$box xMax] + $margin}] [expr {[$box yMax] + $margin}]]
}

proc chain_blocked {keepouts x0 y0 x1 y1} {
  foreach keepout $keepouts {
    lassign $keepout kx0 ky0 kx1 ky1
    if {$x0 < $kx1 && $x1 > $kx0 && $y0 < $ky1 && $y1 > $ky0} {
      return 1
    }
  }
  return 0
}

# ----------------------------------------------------------------------------
# Lanes along each edge
# ----------------------------------------------------------------------------
# On the bottom and top edges a chain lies in one row, its cells side by
# side, and lanes are every other row inward. On the left and right edges a
# chain runs inward along one row from the pin, and every other row takes a
# chain. The empty rows between leave legalization room for the cells that
# were already there.
array unset by_edge
foreach chain $chains {
  lassign $chain bterm cells
  set pin [$bterm getBBox]
  set px [expr {([$pin xMin] + [$pin xMax]) / 2}]
  set py [expr {([$pin yMin] + [$pin yMax]) / 2}]
  set distances [list \
    left   [expr {$px - [$die xMin]}] \
    right  [expr {[$die xMax] - $px}] \
    bottom [expr {$py - [$die yMin]}] \
    top    [expr {[$die yMax] - $py}]]
  set edge left
  foreach {name distance} $distances {
    if {$distance < [dict get $distances $edge]} {
      set edge $name
    }
  }
  set along [expr {$edge in {bottom top} ? $px : $py}]
  lappend by_edge($edge) [list $along $cells]
}

set inset [expr {round($chain_inset * $dbu)}]
set shift [expr {round($chain_shift * $dbu)}]
set moved_cells 0
set moved_distance 0
set farthest 0

foreach edge [array names by_edge] {
  set horizontal [expr {$edge in {bottom top}}]
  if {$horizontal} {
    set low [$core xMin]
    set high [$core xMax]
  } else {
    set low [$core yMin]
    set high [$core yMax]
  }
  set free [lrepeat $chain_lanes $low]

  foreach entry [lsort -integer -index 0 $by_edge($edge)] {
    lassign $entry along cells
    set width 0
    foreach inst $cells {
      incr width [[$inst getMaster] getWidth]
    }
    if {$horizontal} {
      set size [expr {$width + 2 * $site_width}]
      set pitch [expr {2 * $row_height}]
    } else {
      set size [expr {2 * $row_height}]
      set pitch [expr {$width + 2 * $site_width}]
    }

    # First lane that keeps the chain near its pin and off every macro
    set ideal [expr {min(max($along - $size / 2, $low), $high - $size)}]
    set best_lane -1
    set best_start 0
    for {set lane 0} {$lane < $chain_lanes} {incr lane} {
      set start [expr {max($ideal, [lindex $free $lane])}]
      if {$start + $size > $high} {
        continue
      }
      set depth [expr {$inset + $lane * $pitch}]
      if {$horizontal} {
        set y [expr {$edge eq "bottom" ? [$core yMin] + $depth
                                       : [$core yMax] - $depth - $row_height}]
        set box [list $start $y [expr {$start + $size}] [expr {$y + $row_height}]]
      } else {
        set x [expr {$edge eq "left" ? [$core xMin] + $depth
                                     : [$core xMax] - $depth - $width}]
        set box [list $x $start [expr {$x + $width}] [expr {$start + $row_height}]]
      }
      if {[chain_blocked $keepouts {*}$box]} {
        continue
      }
      if {$best_lane < 0 || $start < $best_start} {
        set best_lane $lane
        set best_start $start
        set best_box $box
      }
      if {$start - $ideal <= $shift} {
        break
      }
    }
    if {$best_lane < 0} {
      set first [[lindex $cells 0] getName]
      error "output_chains.tcl: no room at the $edge edge for the chain of $first"
    }
    lset free $best_lane [expr {$best_start + $size}]

    # Cells in chain order from the pin inward
    lassign $best_box x0 y0 x1 y1
    set offset 0
    foreach inst $cells {
      set cell_width [[$inst getMaster] getWidth]
      switch $edge {
        bottom - top {set x [expr {$x0 + $site_width + $offset}]; set y $y0}
        left         {set x [expr {$x0 + $offset}]; set y $y0}
        right        {set x [expr {$x1 - $offset - $cell_width}]; set y $y0}
      }
      lassign [$inst getLocation] old_x old_y
      set distance [expr {abs($x - $old_x) + abs($y - $old_y)}]
      incr moved_distance $distance
      set farthest [expr {max($farthest, $distance)}]
      incr moved_cells
      $inst setLocation $x $y
      incr offset $cell_width
    }
  }
}

# ----------------------------------------------------------------------------
# Summary
# ----------------------------------------------------------------------------
puts [format "output_chains.tcl: %d tight outputs, %d chains placed at their pins, %d kept" \
        [llength $tight_ports] [llength $chains] [llength $kept]]
puts [format "output_chains.tcl: %d cells moved, %.1f um on average, %.1f um at most" \
        $moved_cells [expr {$moved_distance / double(max($moved_cells, 1)) / $dbu}] \
        [expr {$farthest / double($dbu)}]]
foreach entry $kept {
  lassign $entry port_name head reason
  puts "output_chains.tcl: $port_name kept, its head $head $reason"
}
