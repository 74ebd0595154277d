ayb_cov_win.v
ayb_cov_mac.v
ayb_cov.v
