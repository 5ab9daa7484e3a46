// ============================================================================
// ofg_fsb.f
// Sources of the fsb unit
// ============================================================================

rtl/fsb/ofg_fsb_dir.v
rtl/fsb/ofg_fsb_ctx.v
rtl/fsb/ofg_fsb_stream.v
rtl/fsb/ofg_fsb.v
