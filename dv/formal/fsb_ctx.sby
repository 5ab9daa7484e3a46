# ============================================================================
# fsb_ctx.sby
# Feature context ring
# ============================================================================

[options]
mode prove


[engines]
abc pdr

[script]
read_slang -DFORMAL -I. ofg_fsb_ctx.v ofg_fsb_ctx_fv.sv --top ofg_fsb_ctx_fv
prep -top ofg_fsb_ctx_fv
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_params.vh
../../rtl/fsb/ofg_fsb_ctx.v
ofg_fsb_ctx_fv.sv
