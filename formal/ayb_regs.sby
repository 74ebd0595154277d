[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -I include --top ayb_regs_formal ayb_rst_sync.v ayb_regs.v ayb_regs_props.sv
prep -flatten -top ayb_regs_formal

[files]
include/ayb_params.vh ../rtl/include/ayb_params.vh
include/ayb_regmap.vh ../rtl/include/ayb_regmap.vh
../rtl/common/ayb_rst_sync.v
../rtl/regs/ayb_regs.v
ayb_regs_props.sv
