# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net
hierarchy -check -top nfm_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -width
