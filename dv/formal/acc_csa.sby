# ============================================================================
# acc_csa.sby
# Carry-save tree against a plain sum
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang ofg_acc_csa.v ofg_acc_csa_fv.sv --top ofg_acc_csa_fv
prep -top ofg_acc_csa_fv

[files]
../../rtl/acc/ofg_acc_csa.v
ofg_acc_csa_fv.sv
