// Solver float encodings and operator latencies.
// ENCODING
localparam integer AYB_FP_SIG_W = 25;  // hidden one and fraction
localparam integer AYB_FP_EXP_NF = 127;  // exponent field of a non-finite value
localparam integer AYB_FP_EXP_MAX = 126;  // largest finite exponent field
localparam [31:0] AYB_FP_ZERO = 32'h0000_0000;
localparam [31:0] AYB_FP_ONE = 32'h3F00_0000;
localparam [31:0] AYB_FP_NONFINITE = 32'h7F00_0000;  // every non-finite result

// LATENCIES
localparam integer AYB_FP_MUL_LAT = 3;
localparam integer AYB_FP_ADD_LAT = 4;
localparam integer AYB_FP_CMSUB_LAT = 11;
localparam integer AYB_FP_RSQRT_LAT = 30;
localparam integer AYB_FP_CVT_LAT = 3;  // ayb_fp_from_fixed
localparam integer AYB_FP_TOFIX_LAT = 3;  // ayb_fp_to_fixed16
