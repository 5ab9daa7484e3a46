rtl/common/ofg_ram_1r1w.v
rtl/ist/ofg_ist_map.v
rtl/ist/ofg_ist_calc.v
rtl/ist/ofg_ist_land.v
rtl/ist/ofg_ist.v
