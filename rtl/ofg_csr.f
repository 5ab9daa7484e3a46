// ============================================================================
// ofg_csr.f
// Sources of the csr unit
// ============================================================================

rtl/csr/ofg_csr_fifo.v
rtl/csr/ofg_csr_cmd.v
rtl/csr/ofg_csr.v
