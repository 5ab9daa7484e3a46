rtl/common/ofg_ram_1r1w.v
rtl/trg/ofg_trg_bucket.v
rtl/trg/ofg_trg.v
