# =============================================================================
# elab.ys : structural checks after read_slang
# =============================================================================
hierarchy -check -top jcs_ofdm
proc
flatten
opt_clean
# No latch may be inferred anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr
# Loops, undriven and multiply driven nets are errors
check -assert -noinit
