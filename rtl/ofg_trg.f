// ============================================================================
// ofg_trg.f
// Sources of the trg unit
// ============================================================================

rtl/trg/ofg_trg_bucket.v
rtl/trg/ofg_trg.v
