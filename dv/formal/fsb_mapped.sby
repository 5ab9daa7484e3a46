# ============================================================================
# fsb_mapped.sby
# Mapped flag at allocation against mutant M37
# ============================================================================

[options]
mode prove

[engines]
abc scorr; pdr

[script]
# The mutant copy takes its own module name. Registers without reset start
# at zero in both copies, so the payload outputs agree from the first cycle.
! sed -e "s/^module ofg_fsb_ctx (/module ofg_fsb_ctx_m37 (/" -e "s/mapped_q\[c\]     <= 1'b0;/mapped_q[c]     <= 1'b1;/" ofg_fsb_ctx.v > ofg_fsb_ctx_m37.v
! grep -q "mapped_q\[c\]     <= 1'b1;" ofg_fsb_ctx_m37.v
read_slang -DFORMAL -I. ofg_fsb_ctx.v ofg_fsb_ctx_m37.v ofg_fsb_stream.v ofg_fsb_mapped_fv.sv --top ofg_fsb_mapped_fv
prep -top ofg_fsb_mapped_fv
memory_map
opt -fast
flatten
techmap
opt -fast
setundef -undriven -anyseq
setundef -anyseq
setundef -zero -init

[files]
../../rtl/include/ofg_params.vh
../../rtl/fsb/ofg_fsb_ctx.v
../../rtl/fsb/ofg_fsb_stream.v
ofg_fsb_mapped_fv.sv
