// ============================================================================
// ofg_cmp_tb.f
// cmp unit sources with its checker
// ============================================================================

-f rtl/ofg_common.f
-f rtl/ofg_macros_tb.f
-f rtl/ofg_cmp.f
rtl/checkers/ofg_cmp_chk.sv
