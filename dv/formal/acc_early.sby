# ============================================================================
# acc_early.sby
# Accumulator at two trees of depth 2
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. ofg_acc_csa_ref.v ofg_acc_leaf.v ofg_acc_bound.v ofg_acc.v ofg_ram_sp_rom.v ofg_acc_chk.sv ofg_acc_fv.sv --top ofg_acc_fv
connect -set u_acc.g_group[0].u_leaf.g_mem[0].u_leaves.contents rom_g0_m0
connect -set u_acc.g_group[0].u_leaf.g_mem[1].u_leaves.contents rom_g0_m1
connect -set u_acc.g_group[1].u_leaf.g_mem[0].u_leaves.contents rom_g1_m0
connect -set u_acc.g_group[1].u_leaf.g_mem[1].u_leaves.contents rom_g1_m1
prep -top ofg_acc_fv
memory_map
opt -fast
wreduce
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_params.vh
../../rtl/include/ofg_image.vh
ofg_ram_sp_rom.v
ofg_acc_csa_ref.v
../../rtl/acc/ofg_acc_leaf.v
../../rtl/acc/ofg_acc_bound.v
../../rtl/acc/ofg_acc.v
../../rtl/checkers/ofg_acc_chk.sv
ofg_acc_fv.sv
