# ============================================================================
# trg_halt.sby
# Trigger kill switch
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. ofg_ram_1r1w.v ofg_trg_bucket.v ofg_trg.v ofg_trg_halt_fv.sv --top ofg_trg_halt_fv
prep -top ofg_trg_halt_fv
memory_map
opt -fast
setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_params.vh
../../rtl/include/ofg_regs.vh
../../rtl/common/ofg_ram_1r1w.v
../../rtl/trg/ofg_trg_bucket.v
../../rtl/trg/ofg_trg.v
ofg_trg_halt_fv.sv
