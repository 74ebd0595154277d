# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net.
read_slang -F rtl/ayb.f --top ayb_top
hierarchy -check -top ayb_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -initdrv
stat -top ayb_top
