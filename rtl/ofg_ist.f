// ============================================================================
// ofg_ist.f
// Sources of the ist unit
// ============================================================================

rtl/ist/ofg_ist_move.v
rtl/ist/ofg_ist_map.v
rtl/ist/ofg_ist_calc.v
rtl/ist/ofg_ist_land.v
rtl/ist/ofg_ist_record.v
rtl/ist/ofg_ist.v
