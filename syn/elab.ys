# Elaboration checks: no latch, no combinational loop, no undriven or multiply driven net
hierarchy -check -top nfm_top
proc
opt_clean
check -assert -noinit
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
stat -width

# No flip-flop set by the reset. The set pin of the ASAP7 reset flop needs
# more removal time than the reset budget leaves, so a register whose reset
# value has 1 bits is held in a form that resets to 0.
opt_dff
select -assert-none t:$aldff t:$aldffe t:$dffsr t:$dffsre
simplemap t:$adff t:$adffe
select -list t:$_DFF_??1_ t:$_DFFE_??1?_ %u %co:+[Q] w:* %i
select -assert-none t:$_DFF_??1_ t:$_DFFE_??1?_ %u
