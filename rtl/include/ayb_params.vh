// Shared sizes, formats and pipeline positions of the beamformer.
// Included inside each module body, so it carries no include guard.

// ARRAY
localparam integer AYB_NUM_ELEM = 16;
localparam integer AYB_NUM_BEAM = 2;
localparam integer AYB_NUM_LANE = 2;  // samples per element per clock
localparam integer AYB_NUM_TAP = 4;
localparam integer AYB_NUM_DOF = 64;  // space-time index i = 4e + k
localparam integer AYB_DOF_W = 6;
localparam integer AYB_MAX_CONS = 4;

// SAMPLE FORMATS
localparam integer AYB_SAMPLE_W = 16;  // I or Q
localparam integer AYB_CPLX_W = 32;  // {Q, I}
localparam integer AYB_BEAT_W = 64;  // {Q1, I1, Q0, I0}
localparam integer AYB_CAL_W = 16;  // Q2.14
localparam integer AYB_CAL_FRAC = 14;
localparam integer AYB_WEIGHT_W = 16;
localparam integer AYB_PROD_W = 32;
localparam integer AYB_TREE_W = 40;

// DELAYS
localparam integer AYB_ALIGN_W = 6;  // 0..63 samples
localparam integer AYB_TTD_W = 4;  // 0..15 samples
localparam integer AYB_PST_DEPTH = 20;  // tapped line length in samples

// WEIGHT BANK
localparam integer AYB_EXP_W = 6;  // weight exponent, two's complement
localparam integer AYB_SHIFT_W = 6;  // output shift, unsigned
localparam integer AYB_EFF_SHIFT_MAX = 47;
localparam integer AYB_CNT_W = 48;
localparam integer AYB_SWAP_OFFSET_MAX = 28800;
localparam integer AYB_SWAP_OFFSET_W = 15;

// COVARIANCE
localparam integer AYB_SNAP_PERIOD = 64;  // valid beats per snapshot
localparam integer AYB_WIN_SNAPS = 256;
localparam integer AYB_NUM_MAC = 33;
localparam integer AYB_ACC_W = 48;
localparam integer AYB_COV_WORD_W = 2 * AYB_ACC_W * AYB_NUM_MAC;  // 3168
localparam integer AYB_WIN_INTERVAL_W = 10;
localparam integer AYB_WIN_INTERVAL_MIN = 270;
localparam integer AYB_WIN_INTERVAL_RST = 563;

// SOLVER FLOAT: sign, 7-bit exponent (bias 63), 24-bit fraction
localparam integer AYB_FP_W = 32;
localparam integer AYB_FP_EXP_W = 7;
localparam integer AYB_FP_FRAC_W = 24;
localparam integer AYB_FP_BIAS = 63;
localparam integer AYB_FPC_W = 64;  // {im, re}
localparam integer AYB_LOAD_W = 32;  // loading ratio, UQ8.24

// PIPELINE POSITIONS
// A beat on the lane ports in cycle c sits in stage register _sK in cycle c + K.
localparam integer AYB_STG_IN = 1;  // input register, beat valid, sample index
localparam integer AYB_STG_TAG = 2;  // bank tag and beam valid decided
localparam integer AYB_STG_ING_OUT = 5;  // aligned sample out of ingest
localparam integer AYB_STG_PST_OUT = 6;  // steered windows out of pre-steering
localparam integer AYB_STG_MUL = 8;  // last stage that reads a weight bank
localparam integer AYB_LATENCY = 18;  // lane ports to beam ports, in clocks
