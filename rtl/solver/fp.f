ayb_fp_norm.v
ayb_fp_delay.v
ayb_fp_mul.v
ayb_fp_add.v
ayb_fp_cmsub.v
ayb_fp_rsqrt_seed.v
ayb_fp_rsqrt_step.v
ayb_fp_rsqrt.v
ayb_fp_from_fixed.v
ayb_fp_to_fixed16.v
