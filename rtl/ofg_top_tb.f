// ============================================================================
// ofg_top_tb.f
// ofg_top sources with every bound checker
// ============================================================================

-f rtl/ofg_top.f
-f rtl/ofg_macros_tb.f
rtl/checkers/ofg_rx_chk.sv
rtl/checkers/ofg_msg_chk.sv
rtl/checkers/ofg_ist_chk.sv
rtl/checkers/ofg_fsb_chk.sv
rtl/checkers/ofg_cmp_chk.sv
rtl/checkers/ofg_acc_chk.sv
rtl/checkers/ofg_trg_chk.sv
rtl/checkers/ofg_csr_chk.sv
rtl/checkers/ofg_mdl_chk.sv
rtl/checkers/ofg_log_chk.sv
