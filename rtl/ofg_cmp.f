rtl/cmp/ofg_cmp_lane.v
rtl/cmp/ofg_cmp_resolve.v
rtl/cmp/ofg_cmp_group.v
rtl/cmp/ofg_cmp.v
