ayb_cfg_store.v
