# ============================================================================
# rx_fifo.sby
# Receive payload FIFO
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DFORMAL -I. ofg_ram_1r1w.v ofg_rx_fifo.v ofg_rx_fifo_fv.sv --top ofg_rx_fifo_fv
prep -top ofg_rx_fifo_fv
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_params.vh
../../rtl/common/ofg_ram_1r1w.v
../../rtl/rx/ofg_rx_fifo.v
ofg_rx_fifo_fv.sv
