# ============================================================================
# csr_slot.sby
# No two queued commands share a slot
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DCSR_SLOT -I. ofg_csr_fifo.v ofg_csr_cmd.v ofg_csr_cmd_fv.sv --top ofg_csr_cmd_fv
prep -top ofg_csr_cmd_fv
memory_map
opt -fast
wreduce
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_regs.vh
../../rtl/csr/ofg_csr_fifo.v
../../rtl/csr/ofg_csr_cmd.v
ofg_csr_cmd_fv.sv
