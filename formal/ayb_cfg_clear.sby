[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang -D AYB_FORMAL_CLEAR -I include --top ayb_cfg_store_formal ayb_ram_sp_model.v ayb_ram_sp.v ayb_cfg_store.v ayb_cfg_store_props.sv
prep -flatten -top ayb_cfg_store_formal
opt_clean

[files]
include/ayb_params.vh ../rtl/include/ayb_params.vh
include/ayb_regmap.vh ../rtl/include/ayb_regmap.vh
../rtl/common/ayb_ram_sp_model.v
../rtl/common/ayb_ram_sp.v
../rtl/solver/ayb_cfg_store.v
ayb_cfg_store_props.sv
