# ============================================================================
# csr_fifo.sby
# Command queue FIFO
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL ofg_csr_fifo.v ofg_csr_fifo_fv.sv --top ofg_csr_fifo_fv
prep -top ofg_csr_fifo_fv
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/csr/ofg_csr_fifo.v
ofg_csr_fifo_fv.sv
