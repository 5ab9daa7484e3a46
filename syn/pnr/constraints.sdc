# ============================================================================
# constraints.sdc
# Clock and port budgets for unit synthesis and layout
# ============================================================================

# ----------------------------------------------------------------------------
# Clock
# ----------------------------------------------------------------------------
set clock_period 2560
create_clock -name clk -period $clock_period [get_ports clk]

# ----------------------------------------------------------------------------
# Port budgets
# ----------------------------------------------------------------------------
# Units meet at their ports inside one clock, so each side of a boundary gets
# a share of the cycle. Times are in ps.
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]

# The driving unit launches from a flop and can add up to 30% of a cycle of logic
set_input_delay -max 768 -clock clk $data_inputs
# Fastest clock-to-output of the driving flop at the fast corner
set_input_delay -min 20 -clock clk $data_inputs
# The receiving unit can spend up to 30% of a cycle before its capture flop
set_output_delay -max 768 -clock clk [all_outputs]
# Hold time of a capture flop placed directly behind the port
set_output_delay -min -10 -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
