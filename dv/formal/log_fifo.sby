# ============================================================================
# log_fifo.sby
# Log record FIFO
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL ofg_ram_1r1w.v ofg_log_fifo.v ofg_log_fifo_fv.sv --top ofg_log_fifo_fv
prep -top ofg_log_fifo_fv
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/common/ofg_ram_1r1w.v
../../rtl/log/ofg_log_fifo.v
ofg_log_fifo_fv.sv
