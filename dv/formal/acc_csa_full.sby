# ============================================================================
# acc_csa_full.sby
# Full carry-save tree, level by level
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-hierarchical-const -I. ofg_acc_csa.v ofg_acc_bound.v ofg_acc_csa_full_fv.sv --top ofg_acc_csa_full_fv

# 30 triples twice, 8 passed words, 8 links, the two outputs, 64 operands and
# 4 extensions. prep folds the assertions that hold by wiring alone, so they
# are counted before it.
select -assert-count 146 t:$check r:FLAVOR=assert %i
prep -top ofg_acc_csa_full_fv

[files]
../../rtl/include/ofg_params.vh
../../rtl/acc/ofg_acc_csa.v
../../rtl/acc/ofg_acc_bound.v
ofg_acc_csa_full_fv.sv
