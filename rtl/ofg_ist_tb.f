// ============================================================================
// ofg_ist_tb.f
// ist unit sources with its checker
// ============================================================================

-f rtl/ofg_common.f
-f rtl/ofg_macros_tb.f
-f rtl/ofg_ist.f
rtl/checkers/ofg_ist_chk.sv
