// ============================================================================
// ofg_rx_tb.f
// rx unit sources with its checker
// ============================================================================

-f rtl/ofg_common.f
-f rtl/ofg_macros_tb.f
-f rtl/ofg_rx.f
rtl/checkers/ofg_rx_chk.sv
