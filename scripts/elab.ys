# Elaboration checks
hierarchy -check -top hd_top
proc
opt_clean

# Intended latch only in the clock-gate wrapper
select -assert-none t:$*latch* hd_clock_gate*/* %d

# Loops, undriven and multiply driven nets
check -assert
