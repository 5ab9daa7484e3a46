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

# cmp_fsb_ready passes through one gate to both announce readies, inside
# 200 ps. In the fourth layout the pin of fsb_ist_ann_ready lay on the far
# edge from cmp_fsb_ready and the path missed by 128 ps, so the three pins
# share a short stretch of the top edge.
set ready_ports [get_ports {cmp_fsb_ready fsb_msg_ann_ready fsb_ist_ann_ready}]
if {[llength $ready_ports] != 3} {
  error "ofg_fsb_io.tcl: announce ready ports not found"
}
set ready_first [format %.3f [expr {$middle - 4.0}]]
set ready_last [format %.3f [expr {$middle + 4.0}]]
set_io_pin_constraint -region top:$ready_first-$ready_last -pin_names $ready_ports
