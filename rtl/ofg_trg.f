rtl/trg/ofg_trg_bucket.v
rtl/trg/ofg_trg.v
