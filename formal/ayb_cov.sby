[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I include --top ayb_cov_formal ayb_ram_sp_model.v ayb_ram_sp.v ayb_cov_mac.v ayb_cov_win.v ayb_cov.v ayb_cov_props.sv
prep -flatten -top ayb_cov_formal
opt_clean

[files]
include/ayb_params.vh ../rtl/include/ayb_params.vh
../rtl/common/ayb_ram_sp_model.v
../rtl/common/ayb_ram_sp.v
../rtl/cov/ayb_cov_mac.v
../rtl/cov/ayb_cov_win.v
../rtl/cov/ayb_cov.v
ayb_cov_props.sv
