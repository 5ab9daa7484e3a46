# ============================================================================
# hold_passes.tcl
# Further hold repair calls after clock-tree synthesis
# ============================================================================

# repair_timing sets its count of inserted hold buffers to zero whenever it
# backs a buffer out, and it stops once a pass ends with a count no higher
# than the pass began with. A port wired straight to an output port keeps a
# hold slack of +10 ps under the 20 ps margin, and every buffer on it is backed
# out, so a call ends after one or two passes however much is left elsewhere.
# The call is repeated for as long as it still adds cells.
set calls 4

for {set call 1} {$call <= $calls} {incr call} {
  set before [llength [[ord::get_db_block] getInsts]]
  estimate_parasitics -placement
  repair_timing_helper -hold

  set result [catch { detailed_placement } msg]
  if { $result != 0 } {
    error "hold_passes.tcl: detailed placement failed after hold call $call: $msg"
  }

  set added [expr {[llength [[ord::get_db_block] getInsts]] - $before}]
  puts "hold_passes.tcl: call $call added $added cells"
  if { $added == 0 } {
    break
  }
}

check_placement -verbose
estimate_parasitics -placement
report_worst_slack -min -digits 1
report_worst_slack -max -digits 1
