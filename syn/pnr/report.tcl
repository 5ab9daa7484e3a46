# ============================================================================
# report.tcl
# Unrouted nets and per-corner slack of a finished layout
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
read_spef $::env(RESULTS_DIR)/6_final.spef

# A layout finished against earlier port budgets is timed against the
# current ones
if {[info exists ::env(OFG_RETIME_SDC)]} {
  read_sdc $::env(OFG_RETIME_SDC)
}
set_propagated_clock [all_clocks]

# ----------------------------------------------------------------------------
# Routing
# ----------------------------------------------------------------------------
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] == "NULL" } {
    incr unrouted
  }
}
puts "result unrouted $unrouted"

# ----------------------------------------------------------------------------
# Slack per corner
# ----------------------------------------------------------------------------
foreach corner $::env(CORNERS) {
  set setup [sta::worst_slack -corner $corner -max]
  set hold [sta::worst_slack -corner $corner -min]
  puts [format "result corner %s setup %.1f hold %.1f" $corner $setup $hold]
}
exit
