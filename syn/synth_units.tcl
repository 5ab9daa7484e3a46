# ============================================================================
# synth_units.tcl
# Per-unit slack and port constraints under OpenSTA
# ============================================================================

# ----------------------------------------------------------------------------
# Netlist queries
# ----------------------------------------------------------------------------
proc units_of_top {} {
  set units {}
  foreach instance [get_cells *] {
    if {[get_property $instance is_hierarchical]} {
      lappend units $instance
    }
  }
  return $units
}

# An empty instance name stands for the top itself.
proc leaf_cells {instance} {
  if {$instance ne ""} {
    current_instance $instance
  }
  set cells [get_cells -hierarchical -filter "is_hierarchical == 0" *]
  current_instance
  return $cells
}

# Data input pins of a unit, or the top's own data input ports
proc crossings {instance object} {
  set pins {}
  if {$instance eq ""} {
    foreach port [all_inputs] {
      set name [get_full_name $port]
      if {$name ne "clk"} {
        lappend pins [[sta::top_instance] find_pin $name]
      }
    }
    return $pins
  }
  foreach pin [get_pins -of_objects $object] {
    if {[get_property $pin direction] eq "input" && ![string match */clk [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  return $pins
}

# Worst slack over the leaf loads inside the instance on every net that
# crosses into it. A load pin has one driver, so every path through it enters
# from outside and the pin's slack is the worst of those paths. This avoids a
# filtered search through the boundary, which costs a full arrival pass on the
# whole design. The loads are visited one at a time rather than collected, to
# keep the fanout of the comparator inputs out of memory.
proc worst_boundary_load {instance object} {
  set prefix [expr {$instance eq "" ? "" : "$instance/"}]
  set worst ""
  set worst_pin ""
  foreach crossing [crossings $instance $object] {
    # a top port pin has its net on its term
    set net [$crossing net]
    if {$net eq "NULL" && [$crossing term] ne "NULL"} {
      set net [[$crossing term] net]
    }
    if {$net eq "NULL"} {
      continue
    }
    set iterator [$net connected_pin_iterator]
    while {[$iterator has_next]} {
      set pin [$iterator next]
      if {![$pin is_leaf] || ![$pin is_load]
          || ($prefix ne "" && [string first $prefix [get_full_name $pin]] != 0)} {
        continue
      }
      set slack [get_property $pin slack_max]
      if {$slack ne "INF" && ($worst eq "" || $slack < $worst)} {
        set worst $slack
        set worst_pin $pin
      }
    }
    $iterator finish
  }
  return [list $worst $worst_pin]
}

proc path_row {path} {
  return [list [format %.1f [get_property $path slack]] \
    [get_full_name [get_property $path startpoint]] \
    [get_full_name [get_property $path endpoint]]]
}

# ----------------------------------------------------------------------------
# Worst paths of one unit
# ----------------------------------------------------------------------------
proc entering_row {instance object label} {
  lassign [worst_boundary_load $instance $object] worst worst_pin
  if {$worst_pin eq ""} {
    return [list none - -]
  }

  # The search for the full path starts from one flop or port, so it stays in
  # that cone.
  set path [sta::vertex_worst_slack_path [lindex [$worst_pin vertices] 0] max]
  set start [[$path start_path] pin]
  if {[$start is_top_level_port]} {
    set from [get_ports [get_full_name $start]]
  } else {
    set from [$start instance]
  }
  set row [list [format %.1f $worst] [get_full_name $start] [get_full_name $worst_pin]]
  foreach path [find_timing_paths -path_delay max -from $from -through $worst_pin -group_path_count 1] {
    set row [path_row $path]
    if {$worst < 0} {
      puts "unit $label: worst setup path entering through [get_full_name $worst_pin]"
      sta::report_path_ends [list $path]
    }
  }
  return $row
}

proc hold_row {cells} {
  set row [list none - -]
  foreach path [find_timing_paths -path_delay min -to $cells -group_path_count 1] {
    set row [path_row $path]
  }
  return $row
}

# Run after every path that crosses into a unit was made false, so the worst
# path left into the unit starts inside it.
proc internal_row {cells label} {
  set row [list none - -]
  foreach path [find_timing_paths -path_delay max -to $cells -group_path_count 1] {
    set row [path_row $path]
    if {[get_property $path slack] < 0} {
      puts "unit $label: worst setup path inside"
      report_checks -path_delay max -to [get_property $path endpoint] -fields {fanout slew cap} -digits 1
    }
  }
  return $row
}

# ----------------------------------------------------------------------------
# Unit table
# ----------------------------------------------------------------------------
proc write_unit_rows {file_name top} {
  set units {}
  foreach instance [units_of_top] {
    lappend units [list [get_full_name $instance] $instance [get_property $instance ref_name]]
  }
  if {[llength $units] == 0} {
    set units [list [list "" "" $top]]
  }

  # entering and hold, on the full timing
  set rows {}
  foreach unit $units {
    lassign $unit instance object module
    set label [expr {$instance eq "" ? $top : $instance}]
    lappend rows [concat [list $label $module entering] [entering_row $instance $object $label]]
    lappend rows [concat [list $label $module hold] [hold_row [leaf_cells $instance]]]
  }

  # inside, once every crossing is false
  set boundary {}
  foreach unit $units {
    lassign $unit instance object module
    set boundary [concat $boundary [crossings $instance $object]]
  }
  set_false_path -setup -through $boundary
  foreach unit $units {
    lassign $unit instance object module
    set label [expr {$instance eq "" ? $top : $instance}]
    lappend rows [concat [list $label $module internal] [internal_row [leaf_cells $instance] $label]]
  }

  set channel [open $file_name w]
  foreach row $rows {
    puts $channel [join $row "\t"]
  }
  close $channel
}

# ----------------------------------------------------------------------------
# Port constraints
# ----------------------------------------------------------------------------
proc write_ports {file_name} {
  set channel [open $file_name w]
  foreach port [all_inputs] {
    puts $channel "input\t[get_full_name $port]"
  }
  foreach port [all_outputs] {
    puts $channel "output\t[get_full_name $port]"
  }
  close $channel
}
