# ============================================================================
# csr_cmd.sby
# Command credit and dispatch properties
# ============================================================================

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL -I. ofg_csr_fifo.v ofg_csr_cmd.v ofg_csr_cmd_fv.sv --top ofg_csr_cmd_fv
prep -top ofg_csr_cmd_fv
memory_map
opt -fast
wreduce
opt -fast

# csr_owner proves the slot owner and busy slot properties. This job takes
# them as assumptions one cycle late, so each job's step rests only on the
# other job's properties in the previous cycle. chformal -skip puts a gate on
# the enable, which keeps the early pass of sby from moving the delayed
# assumptions back into the same cycle, where the two jobs would prove each
# other in a circle.
select -set slots t:$check ofg_csr_cmd_fv/*f_owner ofg_csr_cmd_fv/*f_slot_busy %u %i
select -assert-count 96 @slots
chformal -assert -delay 1 @slots
chformal -assert -skip 1 @slots
chformal -assert -assert2assume @slots
select -assert-count 17 t:$check r:FLAVOR=assert %i

setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_regs.vh
../../rtl/csr/ofg_csr_fifo.v
../../rtl/csr/ofg_csr_cmd.v
ofg_csr_cmd_fv.sv
