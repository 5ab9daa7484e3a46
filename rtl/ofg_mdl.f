// ============================================================================
// ofg_mdl.f
// Sources of the mdl unit
// ============================================================================

rtl/mdl/ofg_mdl_reader.v
rtl/mdl/ofg_mdl_check.v
rtl/mdl/ofg_mdl_loader.v
rtl/mdl/ofg_mdl_canary.v
rtl/mdl/ofg_mdl.v
