# ============================================================================
# trg_bucket.sby
# One regulator bucket
# ============================================================================

[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -DFORMAL ofg_trg_bucket.v ofg_trg_bucket_fv.sv --top ofg_trg_bucket_fv
prep -top ofg_trg_bucket_fv

[files]
../../rtl/trg/ofg_trg_bucket.v
ofg_trg_bucket_fv.sv
