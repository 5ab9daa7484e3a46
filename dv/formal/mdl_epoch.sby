# ============================================================================
# mdl_epoch.sby
# Bank ownership and epochs in mdl
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. ofg_mdl.v stub_mdl_loader.v stub_mdl_canary.v stub_mdl_reader.v ofg_mdl_fv.sv --top ofg_mdl_fv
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
