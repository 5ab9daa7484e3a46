// ============================================================================
// ofg_rx.f
// Sources of the rx unit
// ============================================================================

rtl/rx/ofg_rx_crc.v
rtl/rx/ofg_rx_hdr.v
rtl/rx/ofg_rx_fifo.v
rtl/rx/ofg_rx.v
