# Elaboration checks on the whole design
hierarchy -check -top aa_top
proc
# No latch may be inferred anywhere
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
opt_clean
# Loops, undriven and multiply driven nets are errors
check -assert -noinit
stat -top aa_top
