ayb_presteer.v
