// ============================================================================
// ofg_cmp.f
// Sources of the cmp unit
// ============================================================================

rtl/common/ofg_ram_flop.v
rtl/cmp/ofg_cmp_oldest.v
rtl/cmp/ofg_cmp_heap.v
rtl/cmp/ofg_cmp_push.v
rtl/cmp/ofg_cmp_lanes.v
rtl/cmp/ofg_cmp_update.v
rtl/cmp/ofg_cmp_resolve.v
rtl/cmp/ofg_cmp_group.v
rtl/cmp/ofg_cmp.v
