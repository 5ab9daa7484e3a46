# ============================================================================
# elab.ys
# Whole-design elaboration checks for make elab
# ============================================================================
read_slang -DOFG_SYN_MACROS -I rtl/include -f rtl/ofg_top.f -f rtl/ofg_macros_tb.f --top ofg_top
hierarchy -check -top ofg_top
proc
flatten
opt_clean

# undriven, multiply driven and looped nets, then latches
check -assert
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
