# ============================================================================
# ofg_fsb_io.tcl
# Pin region of the ofg_fsb decision stream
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
