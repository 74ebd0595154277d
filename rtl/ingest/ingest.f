ayb_ingest_cal.v
ayb_ingest_align.v
ayb_ingest.v
