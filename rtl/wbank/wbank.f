ayb_wbank_store.v
ayb_wbank_sched.v
ayb_wbank.v
