# ============================================================================
# ofg_cmp_fastroute.tcl
# Global routing capacity of ofg_cmp per layer
# ============================================================================

source $::env(PLATFORM_DIR)/fastroute.tcl

# M2 and M3 are derated beyond the platform's 25% so that global routing moves
# the longer wires to M4 and M5 and leaves the cell pins room on M2
set_global_routing_layer_adjustment M2 0.50
set_global_routing_layer_adjustment M3 0.40
