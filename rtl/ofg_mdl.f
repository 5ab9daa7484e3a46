rtl/mdl/ofg_mdl.v
rtl/mdl/ofg_mdl_reader.v
rtl/mdl/ofg_mdl_loader.v
