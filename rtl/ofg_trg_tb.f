// ============================================================================
// ofg_trg_tb.f
// trg unit sources with its checker
// ============================================================================

-f rtl/ofg_common.f
-f rtl/ofg_macros_tb.f
-f rtl/ofg_trg.f
rtl/checkers/ofg_trg_chk.sv
