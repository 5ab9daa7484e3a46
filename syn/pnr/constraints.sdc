# ============================================================================
# constraints.sdc
# Clock and port budgets for unit synthesis and layout
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clk_period 2560
create_clock -name clk -period $clk_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port reference
# ----------------------------------------------------------------------------
# In the chip every port is driven or sampled by a flop of a neighbouring unit
# on the same clock tree, and rst_n comes from the reset synchronizer flop on
# it. Port delays are therefore counted from the clock at one flop of this
# unit. After CTS that edge carries the insertion delay of the tree at each
# corner, as the neighbouring flop would, and before CTS it is the ideal edge.
# Against the bare clock every input hold check would carry the whole
# insertion delay (about 100 ps at the fast corner and 180 ps at the slow one),
# and hold repair would fill it with buffers.
set reference_flops [get_cells -filter "ref_name =~ DFF*" [all_registers -rise_clock clk]]
if {[llength $reference_flops] == 0} {
  error "constraints.sdc: no flop to time the ports against"
}
set reference_pin [get_pins -of_objects [lindex $reference_flops 0] -filter is_register_clock]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Every net between two units has one budget, the time its driver may use
# from the launching clock edge (syn/pnr/port_budgets.tcl). The driving unit
# gets the period less that budget as output delay and the receiving unit the
# budget as input delay, so unit layouts compose into one cycle at every
# boundary. Ports of the block itself share the cycle with the logic outside
# it. A design with no row in the table, the full ofg_top, is timed with the
# block budgets on every port. Times are in ps.
set block_input_delay  768
set block_output_delay 768
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

if {[info exists ::env(OFG_PORT_BUDGETS)]} {
  set budget_file $::env(OFG_PORT_BUDGETS)
} else {
  set budget_file [file join [file dirname [file normalize [info script]]] port_budgets.tcl]
}
if {![file exists $budget_file]} {
  error "constraints.sdc: no port budget table $budget_file"
}
source $budget_file

# Ports by name without the bit index, because synthesis may split buses
array unset ports_by_name
foreach port_object [concat [all_inputs] [all_outputs]] {
  lappend ports_by_name([regsub {\[.*} [get_name $port_object] ""]) $port_object
}

set design [current_design]
array unset budgeted
foreach {unit port direction delay driver} $ofg_port_budgets {
  if {$unit ne $design} {
    continue
  }
  if {![info exists ports_by_name($port)]} {
    error "constraints.sdc: $design has no port $port of the budget table"
  }
  set ports $ports_by_name($port)
  if {$direction eq "input"} {
    set_input_delay -max $delay -clock clk -reference_pin $reference_pin $ports
  } else {
    set_output_delay -max $delay -clock clk -reference_pin $reference_pin $ports
  }
  set budgeted($port) 1
}

# Block ports, and every port of the full design
foreach port_object $data_inputs {
  if {![info exists budgeted([regsub {\[.*} [get_name $port_object] ""])]} {
    set_input_delay -max $block_input_delay -clock clk -reference_pin $reference_pin $port_object
  }
}
foreach port_object [all_outputs] {
  if {![info exists budgeted([regsub {\[.*} [get_name $port_object] ""])]} {
    set_output_delay -max $block_output_delay -clock clk -reference_pin $reference_pin \
      $port_object
  }
}

# The fastest ASAP7 flop switches about 32 ps after its clock at the fast
# corner. The rest covers skew between the reference flop and the real driver.
set_input_delay -min 20 -clock clk -reference_pin $reference_pin $data_inputs
# Hold time of a capture flop placed directly behind the port
set_output_delay -min -10 -clock clk -reference_pin $reference_pin [all_outputs]

# An output drives the first repeater of its route between units and about
# 40 um of wire to it
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 10 [all_outputs]
