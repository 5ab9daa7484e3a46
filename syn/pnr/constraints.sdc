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
# Units meet at their ports inside one clock, so each side of a boundary gets
# a share of the cycle. Times are in ps.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# The driving unit launches from a flop and can add up to 30% of a cycle of logic
set_input_delay -max 768 -clock clk -reference_pin $reference_pin $data_inputs
# The fastest ASAP7 flop switches about 32 ps after its clock at the fast
# corner. The rest covers skew between the reference flop and the real driver.
set_input_delay -min 20 -clock clk -reference_pin $reference_pin $data_inputs
# The receiving unit can spend up to 30% of a cycle before its capture flop
set_output_delay -max 768 -clock clk -reference_pin $reference_pin [all_outputs]
# Hold time of a capture flop placed directly behind the port
set_output_delay -min -10 -clock clk -reference_pin $reference_pin [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
