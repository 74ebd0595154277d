[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
read_slang -I include --top ayb_wbank_formal ayb_wbank_store.v ayb_wbank_sched.v ayb_wbank.v ayb_wbank_props.sv
prep -flatten -top ayb_wbank_formal
opt_clean

[files]
include/ayb_params.vh ../rtl/include/ayb_params.vh
include/ayb_regmap.vh ../rtl/include/ayb_regmap.vh
../rtl/wbank/ayb_wbank_store.v
../rtl/wbank/ayb_wbank_sched.v
../rtl/wbank/ayb_wbank.v
ayb_wbank_props.sv
