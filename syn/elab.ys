# Elaboration check of the whole design: no latch, loop, undriven or multiply driven net.
read_slang -F rtl/ayb.f --top ayb_top
hierarchy -check -top ayb_top
proc
opt_clean
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr t:$sr
check -assert -initdrv
stat -top ayb_top

# PORT TO PORT
# With every flop and memory removed, no output may stay connected to an input,
# so nothing on the ports reaches an output in the same cycle.
flatten
delete t:$*dff* t:$mem* t:$*latch* t:$sr
opt_clean
select -assert-none i:* %co* o:* %i
