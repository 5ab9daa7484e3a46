// ============================================================================
// ofg_acc.f
// Sources of the acc unit
// ============================================================================

rtl/acc/ofg_acc_csa.v
rtl/acc/ofg_acc_leaf.v
rtl/acc/ofg_acc_bound.v
rtl/acc/ofg_acc.v
