// ============================================================================
// ofg_log.f
// Sources of the log unit
// ============================================================================

rtl/log/ofg_log_fifo.v
rtl/log/ofg_log_queue.v
rtl/log/ofg_log.v
