# ============================================================================
# mdl_wrap.sby
# Bank epochs across the 16-bit wrap
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DMDL_WRAP -I. ofg_mdl.v stub_mdl_loader.v stub_mdl_canary.v stub_mdl_reader.v ofg_mdl_fv.sv --top ofg_mdl_fv
prep -top ofg_mdl_fv
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_params.vh
../../rtl/include/ofg_image.vh
../../rtl/include/ofg_regs.vh
../../rtl/mdl/ofg_mdl.v
stub_mdl_loader.v
stub_mdl_canary.v
stub_mdl_reader.v
ofg_mdl_fv.sv
