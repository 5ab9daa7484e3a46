# ============================================================================
# csr_urgent.sby
# Urgency properties of the command queue
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -DCSR_ORDER -DCSR_URGENT -I. ofg_csr_fifo.v ofg_csr_cmd.v ofg_csr_cmd_fv.sv --top ofg_csr_cmd_fv
prep -top ofg_csr_cmd_fv

# Unread bits of the offer register are cut first, so opt_mem narrows the
# descriptor pool to the bits the properties read before it is mapped.
splitcells t:$dff t:$adff
opt_clean
opt_mem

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
