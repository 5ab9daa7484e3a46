// ============================================================================
// ofg_top.f
// Shipped sources of ofg_top
// ============================================================================

-f rtl/ofg_common.f
-f rtl/ofg_rx.f
-f rtl/ofg_msg.f
-f rtl/ofg_ist.f
-f rtl/ofg_fsb.f
-f rtl/ofg_cmp.f
-f rtl/ofg_acc.f
-f rtl/ofg_trg.f
-f rtl/ofg_mdl.f
-f rtl/ofg_csr.f
-f rtl/ofg_log.f
rtl/top/ofg_top.v
