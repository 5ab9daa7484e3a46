// ============================================================================
// ofg_common.f
// Shared reset and memory wrappers
// ============================================================================

rtl/common/ofg_rst_sync.v
rtl/common/ofg_ram_sp.v
rtl/common/ofg_ram_1r1w.v
