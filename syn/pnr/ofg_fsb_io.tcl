# ============================================================================
# ofg_fsb_io.tcl
# Pin regions of ofg_fsb pass-through paths
# ============================================================================

# The decision inputs reach fsb_trg_* through logic and no register, inside
# the 40% of the cycle that the port budgets leave. Their pins are therefore
# kept together in the middle of the bottom edge, so that the stream logic is
# placed beside them and no port wire crosses the die. The map result from ist
# is registered first and needs no place here.
set stream_ports [get_ports {acc_fsb_dec_* fsb_trg_*}]
if {[llength $stream_ports] == 0} {
  error "ofg_fsb_io.tcl: no decision-stream port found"
}

# 182 pins at two M5 tracks need 18 um, so 48 um leaves the pin placer room
set stream_span 48.0

set block [ord::get_db_block]
set die [$block getDieArea]
set dbu [$block getDbUnitsPerMicron]
set middle [expr {([$die xMin] + [$die xMax]) / 2.0 / $dbu}]
set first [format %.3f [expr {$middle - $stream_span / 2}]]
set last [format %.3f [expr {$middle + $stream_span / 2}]]

set_io_pin_constraint -region bottom:$first-$last -pin_names $stream_ports

# Two more inputs pass through a gate or two to an output within 200 to
# 280 ps. In the fourth layout the pins of fsb_ist_ann_ready and
# fsb_mdl_cny_alloc_ready lay far from their inputs and missed by 83 and
# 13 ps. The announce inputs arrive from 1,800 ps and pass an eight-slot
# reduction to the register of fsb_mdl_cny_ann_taken, which missed by 56 ps
# with their pins spread over the edge. Each group gets a short stretch of
# the top edge, the announce group beside the readies it depends on.
set pass_groups {
  {msg_fsb_ann_open msg_fsb_ann_now msg_fsb_ann_wait msg_fsb_ann_lane msg_fsb_ann_rx
   rx_msg_bytes mdl_fsb_cny_ann_valid fsb_mdl_cny_ann_taken}
  {cmp_fsb_ready fsb_msg_ann_ready fsb_ist_ann_ready}
  {msg_fsb_alloc_valid fsb_mdl_cny_alloc_ready}
}
set spans {24.0 8.0 8.0}
set offset -40.0
foreach names $pass_groups span $spans {
  foreach name $names {
    if {[llength [get_ports $name]] == 0} {
      error "ofg_fsb_io.tcl: no port $name"
    }
  }
  set group [get_ports $names]
  set group_first [format %.3f [expr {$middle + $offset}]]
  set group_last [format %.3f [expr {$middle + $offset + $span}]]
  set_io_pin_constraint -region top:$group_first-$group_last -pin_names $group
  set offset [expr {$offset + $span + 4.0}]
}
