# ============================================================================
# csr_stats.sby
# Statistics counters against a reference
# ============================================================================

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. ofg_csr_fifo.v ofg_csr_cmd.v ofg_csr.v ofg_csr_count_fv.sv --top ofg_csr_count_fv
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
