# ============================================================================
# csr_owner.sby
# Command slot owner and busy slots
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

# The credit and dispatch properties are proved by csr_cmd and taken here one
# cycle late, as csr_cmd takes the slot properties.
select -set slots t:$check ofg_csr_cmd_fv/*f_owner ofg_csr_cmd_fv/*f_slot_busy %u %i
select -set others t:$check r:FLAVOR=assert %i @slots %d
select -assert-count 96 @slots
select -assert-count 17 @others
chformal -assert -delay 1 @others
chformal -assert -skip 1 @others
chformal -assert -assert2assume @others
select -assert-count 96 t:$check r:FLAVOR=assert %i

setundef -undriven -anyseq
setundef -anyseq

[files]
../../rtl/include/ofg_regs.vh
../../rtl/csr/ofg_csr_fifo.v
../../rtl/csr/ofg_csr_cmd.v
ofg_csr_cmd_fv.sv
