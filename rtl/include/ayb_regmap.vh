// APB register map: byte offsets, fields and reset values.
// Included inside each module body, so it carries no include guard.

localparam integer AYB_APB_ADDR_W = 16;
localparam integer AYB_APB_DATA_W = 32;

// GLOBAL BLOCK
localparam [15:0] AYB_REG_ID = 16'h0000;
localparam [15:0] AYB_REG_VERSION = 16'h0004;
localparam [15:0] AYB_REG_ENGINE_CTRL = 16'h0008;
localparam [15:0] AYB_REG_ENGINE_STATUS = 16'h000C;
localparam [15:0] AYB_REG_INT_STATUS = 16'h0010;
localparam [15:0] AYB_REG_INT_ENABLE = 16'h0014;
localparam [15:0] AYB_REG_COUNTER_LO = 16'h0018;
localparam [15:0] AYB_REG_COUNTER_HI = 16'h001C;
localparam [15:0] AYB_REG_ELEM_SAT = 16'h0020;
localparam [15:0] AYB_REG_WIN_INTERVAL = 16'h0024;
localparam [15:0] AYB_REG_SWAP_OFFSET = 16'h0028;
localparam [15:0] AYB_REG_LOADING = 16'h002C;
localparam [15:0] AYB_REG_WIN_END_LO = 16'h0030;
localparam [15:0] AYB_REG_WIN_END_HI = 16'h0034;
localparam [15:0] AYB_REG_SOLVE_STATUS = 16'h0038;
localparam [15:0] AYB_REG_SOLVE_CYCLES = 16'h003C;

localparam [31:0] AYB_ID_VALUE = 32'h4159_4246;  // "AYBF"
localparam [31:0] AYB_VERSION_VALUE = 32'h0001_0000;

// ENGINE_CTRL fields
localparam integer AYB_ENG_RUN_BIT = 0;
localparam integer AYB_ENG_SINGLE_BIT = 1;
localparam integer AYB_ENG_ABORT_BIT = 2;

// ENGINE_STATUS fields
localparam integer AYB_ENG_ST_WINDOW_BIT = 0;
localparam integer AYB_ENG_ST_READOUT_BIT = 1;
localparam integer AYB_ENG_ST_SOLVE_BIT = 2;
localparam integer AYB_ENG_ST_WRITE_BIT = 3;

// SOLVE_STATUS fields
localparam integer AYB_SOL_ST_SHARED_FAULT_BIT = 0;
localparam integer AYB_SOL_ST_BEAM0_FAULT_BIT = 1;
localparam integer AYB_SOL_ST_BEAM1_FAULT_BIT = 2;
localparam integer AYB_SOL_ST_NONFINITE_BIT = 3;
localparam integer AYB_SOL_ST_PIVOT_LSB = 8;  // 6-bit failing pivot index
localparam integer AYB_SOL_ST_BEAM0_CAUSE_LSB = 16;  // 4-bit cause code
localparam integer AYB_SOL_ST_BEAM1_CAUSE_LSB = 20;

// Beam fault cause codes
localparam [3:0] AYB_CAUSE_NONE = 4'd0;
localparam [3:0] AYB_CAUSE_SHARED = 4'd1;
localparam [3:0] AYB_CAUSE_GRAM_PIVOT = 4'd2;
localparam [3:0] AYB_CAUSE_NONFINITE = 4'd3;
localparam [3:0] AYB_CAUSE_SHIFT_RANGE = 4'd4;
localparam [3:0] AYB_CAUSE_CONSTRAINT = 4'd5;

// INTERRUPT BITS
localparam integer AYB_INT_W = 21;
localparam integer AYB_INT_LANE_MISMATCH = 0;
localparam integer AYB_INT_ELEM_SAT = 1;
localparam integer AYB_INT_BEAM0_OVERFLOW = 2;
localparam integer AYB_INT_BEAM1_OVERFLOW = 3;
localparam integer AYB_INT_BEAM0_SWAP = 4;
localparam integer AYB_INT_BEAM1_SWAP = 5;
localparam integer AYB_INT_BEAM0_LATE = 6;
localparam integer AYB_INT_BEAM1_LATE = 7;
localparam integer AYB_INT_WINDOW_END = 8;
localparam integer AYB_INT_SOLVE_DONE = 9;
localparam integer AYB_INT_SOLVE_FAULT = 10;
localparam integer AYB_INT_BEAM0_FAULT = 11;
localparam integer AYB_INT_BEAM1_FAULT = 12;
localparam integer AYB_INT_BEAM0_DISCARD = 13;
localparam integer AYB_INT_BEAM1_DISCARD = 14;
localparam integer AYB_INT_BEAM0_ARM_CANCEL = 15;
localparam integer AYB_INT_BEAM1_ARM_CANCEL = 16;
localparam integer AYB_INT_BEAM0_COMMIT = 17;
localparam integer AYB_INT_BEAM1_COMMIT = 18;
localparam integer AYB_INT_ABORT_DONE = 19;
localparam integer AYB_INT_WINDOW_LATE = 20;

// ELEMENT BLOCK: element e at AYB_REG_ELEM_BASE + AYB_ELEM_STRIDE * e
localparam [15:0] AYB_REG_ELEM_BASE = 16'h0100;
localparam [15:0] AYB_ELEM_STRIDE = 16'h0008;
localparam [15:0] AYB_ELEM_CAL = 16'h0000;  // {Q, I}, Q2.14
localparam [15:0] AYB_ELEM_ALIGN = 16'h0004;  // [5:0]
localparam [31:0] AYB_CAL_RST = 32'h0000_4000;  // 1.0 + 0j

// BEAM BLOCK: beam b at AYB_REG_BEAM_BASE * (b + 1)
localparam [15:0] AYB_REG_BEAM_BASE = 16'h1000;
localparam [15:0] AYB_BEAM_CTRL = 16'h0000;
localparam [15:0] AYB_BEAM_STATUS = 16'h0004;
localparam [15:0] AYB_BEAM_ARM_LO = 16'h0008;
localparam [15:0] AYB_BEAM_ARM_HI = 16'h000C;
localparam [15:0] AYB_BEAM_SHADOW_SCALE = 16'h0010;
localparam [15:0] AYB_BEAM_SHADOW_TTD_LO = 16'h0014;
localparam [15:0] AYB_BEAM_SHADOW_TTD_HI = 16'h0018;
localparam [15:0] AYB_BEAM_LIVE_SCALE = 16'h0020;
localparam [15:0] AYB_BEAM_LIVE_TTD_LO = 16'h0024;
localparam [15:0] AYB_BEAM_LIVE_TTD_HI = 16'h0028;
localparam [15:0] AYB_BEAM_CFG_COMMIT = 16'h0030;
localparam [15:0] AYB_BEAM_CFG_K = 16'h0034;
localparam [15:0] AYB_BEAM_CFG_SCALE = 16'h0038;
localparam [15:0] AYB_BEAM_CFG_TTD_LO = 16'h003C;
localparam [15:0] AYB_BEAM_CFG_TTD_HI = 16'h0040;
localparam [15:0] AYB_BEAM_CFG_F = 16'h0050;  // 4 words
localparam [15:0] AYB_BEAM_SHADOW_W = 16'h0100;  // 64 words
localparam [15:0] AYB_BEAM_LIVE_W = 16'h0200;  // 64 words
localparam [15:0] AYB_BEAM_CFG_QW = 16'h0300;  // 64 words
localparam [15:0] AYB_BEAM_CFG_C = 16'h0400;  // 256 words, column j at 0x400 + 0x100 * j

// BEAM_CTRL fields
localparam integer AYB_BEAM_ENABLE_BIT = 0;
localparam integer AYB_BEAM_ADAPTIVE_BIT = 1;

// BEAM_STATUS fields
localparam integer AYB_BEAM_ST_LIVE_BIT = 0;
localparam integer AYB_BEAM_ST_ARMED_BIT = 1;
localparam integer AYB_BEAM_ST_AUTO_BIT = 2;
localparam integer AYB_BEAM_ST_COMMIT_BIT = 3;
localparam integer AYB_BEAM_ST_HOST_OWNS_BIT = 4;
localparam integer AYB_BEAM_ST_SHADOW_BUSY_BIT = 5;

// SCALE fields: exponent [5:0] two's complement, output shift [13:8]
localparam integer AYB_SCALE_EXP_LSB = 0;
localparam integer AYB_SCALE_SHIFT_LSB = 8;
