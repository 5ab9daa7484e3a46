// ============================================================================
// ofg_macros_tb.f
// Memory macro tiling and simulation models
// ============================================================================

rtl/common/ofg_ram_sp_macro.v
rtl/common/ofg_ram_1r1w_macro.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeregfile_128x64.v
