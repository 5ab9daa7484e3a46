[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang --allow-hierarchical-const ofg_acc_csa.v ofg_acc_csa_full_fv.sv --top ofg_acc_csa_full_fv

# 30 triples, 8 passed words, 8 links and the two outputs. prep folds the
# assertions that hold by wiring alone, so they are counted before it.
select -assert-count 48 t:$check r:FLAVOR=assert %i
prep -top ofg_acc_csa_full_fv

[files]
../../rtl/acc/ofg_acc_csa.v
ofg_acc_csa_full_fv.sv
