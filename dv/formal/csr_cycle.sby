# ============================================================================
# csr_cycle.sby
# Cycle count and its paired reads
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DCSR_CYCLE -I. ofg_csr_fifo.v ofg_csr_cmd.v ofg_csr.v ofg_csr_count_fv.sv --top ofg_csr_count_fv
prep -top ofg_csr_count_fv
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_params.vh
../../rtl/include/ofg_regs.vh
../../rtl/csr/ofg_csr_fifo.v
../../rtl/csr/ofg_csr_cmd.v
../../rtl/csr/ofg_csr.v
ofg_csr_count_fv.sv
