ayb_cmb_add_level.v
ayb_cmb_round.v
ayb_cmb_prod.v
ayb_cmb_lane.v
ayb_combiner.v
