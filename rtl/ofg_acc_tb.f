// ============================================================================
// ofg_acc_tb.f
// acc unit sources with its checker
// ============================================================================

-f rtl/ofg_common.f
-f rtl/ofg_macros_tb.f
-f rtl/ofg_acc.f
rtl/checkers/ofg_acc_chk.sv
