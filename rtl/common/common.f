ayb_rst_sync.v
ayb_ram_sp_model.v
ayb_ram_sp.v
ayb_ram_1r1w_model.v
ayb_ram_1r1w.v
