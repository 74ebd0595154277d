#ifndef AYB_REGS_H
#define AYB_REGS_H

/* BUS */
#define AYB_APB_ADDR_W 16
#define AYB_APB_DATA_W 32

/* GLOBAL BLOCK */
#define AYB_REG_ID            0x0000u
#define AYB_REG_VERSION       0x0004u
#define AYB_REG_ENGINE_CTRL   0x0008u
#define AYB_REG_ENGINE_STATUS 0x000Cu
#define AYB_REG_INT_STATUS    0x0010u
#define AYB_REG_INT_ENABLE    0x0014u
#define AYB_REG_COUNTER_LO    0x0018u
#define AYB_REG_COUNTER_HI    0x001Cu
#define AYB_REG_ELEM_SAT      0x0020u
#define AYB_REG_WIN_INTERVAL  0x0024u
#define AYB_REG_SWAP_OFFSET   0x0028u
#define AYB_REG_LOADING       0x002Cu
#define AYB_REG_WIN_END_LO    0x0030u
#define AYB_REG_WIN_END_HI    0x0034u
#define AYB_REG_SOLVE_STATUS  0x0038u
#define AYB_REG_SOLVE_CYCLES  0x003Cu

#define AYB_ID_VALUE      0x41594246u /* "AYBF" */
#define AYB_VERSION_VALUE 0x00010000u

/* ENGINE_CTRL */
#define AYB_ENG_RUN_BIT    0
#define AYB_ENG_SINGLE_BIT 1
#define AYB_ENG_ABORT_BIT  2

/* ENGINE_STATUS */
#define AYB_ENG_ST_WINDOW_BIT  0
#define AYB_ENG_ST_READOUT_BIT 1
#define AYB_ENG_ST_SOLVE_BIT   2
#define AYB_ENG_ST_WRITE_BIT   3

/* SOLVE_STATUS */
#define AYB_SOL_ST_SHARED_FAULT_BIT 0
#define AYB_SOL_ST_BEAM0_FAULT_BIT  1
#define AYB_SOL_ST_BEAM1_FAULT_BIT  2
#define AYB_SOL_ST_NONFINITE_BIT    3
#define AYB_SOL_ST_PIVOT_LSB        8  /* 6 bits */
#define AYB_SOL_ST_BEAM0_CAUSE_LSB  16 /* 4 bits */
#define AYB_SOL_ST_BEAM1_CAUSE_LSB  20

#define AYB_SOL_ST_PIVOT(status) (((status) >> AYB_SOL_ST_PIVOT_LSB) & 0x3Fu)
#define AYB_SOL_ST_CAUSE(status, beam) \
  (((status) >> (AYB_SOL_ST_BEAM0_CAUSE_LSB + 4 * (beam))) & 0xFu)

/* Beam fault causes */
#define AYB_CAUSE_NONE        0u
#define AYB_CAUSE_SHARED      1u
#define AYB_CAUSE_GRAM_PIVOT  2u
#define AYB_CAUSE_NONFINITE   3u
#define AYB_CAUSE_SHIFT_RANGE 4u
#define AYB_CAUSE_CONSTRAINT  5u

/* INTERRUPT BITS */
#define AYB_INT_W                21
#define AYB_INT_LANE_MISMATCH    0
#define AYB_INT_ELEM_SAT         1
#define AYB_INT_BEAM0_OVERFLOW   2
#define AYB_INT_BEAM1_OVERFLOW   3
#define AYB_INT_BEAM0_SWAP       4
#define AYB_INT_BEAM1_SWAP       5
#define AYB_INT_BEAM0_LATE       6
#define AYB_INT_BEAM1_LATE       7
#define AYB_INT_WINDOW_END       8
#define AYB_INT_SOLVE_DONE       9
#define AYB_INT_SOLVE_FAULT      10
#define AYB_INT_BEAM0_FAULT      11
#define AYB_INT_BEAM1_FAULT      12
#define AYB_INT_BEAM0_DISCARD    13
#define AYB_INT_BEAM1_DISCARD    14
#define AYB_INT_BEAM0_ARM_CANCEL 15
#define AYB_INT_BEAM1_ARM_CANCEL 16
#define AYB_INT_BEAM0_COMMIT     17
#define AYB_INT_BEAM1_COMMIT     18
#define AYB_INT_ABORT_DONE       19
#define AYB_INT_WINDOW_LATE      20

#define AYB_INT_ALL ((1u << AYB_INT_W) - 1u)

/* ELEMENT BLOCK */
#define AYB_REG_ELEM_BASE 0x0100u
#define AYB_ELEM_STRIDE   0x0008u
#define AYB_ELEM_CAL      0x0000u /* {Q, I}, Q2.14 */
#define AYB_ELEM_ALIGN    0x0004u /* [5:0] */
#define AYB_CAL_RST       0x00004000u

#define AYB_ELEM_ADDR(elem, reg) (AYB_REG_ELEM_BASE + AYB_ELEM_STRIDE * (elem) + (reg))

/* BEAM BLOCK */
#define AYB_REG_BEAM_BASE      0x1000u
#define AYB_BEAM_CTRL          0x0000u
#define AYB_BEAM_STATUS        0x0004u
#define AYB_BEAM_ARM_LO        0x0008u
#define AYB_BEAM_ARM_HI        0x000Cu
#define AYB_BEAM_SHADOW_SCALE  0x0010u
#define AYB_BEAM_SHADOW_TTD_LO 0x0014u
#define AYB_BEAM_SHADOW_TTD_HI 0x0018u
#define AYB_BEAM_LIVE_SCALE    0x0020u
#define AYB_BEAM_LIVE_TTD_LO   0x0024u
#define AYB_BEAM_LIVE_TTD_HI   0x0028u
#define AYB_BEAM_CFG_COMMIT    0x0030u
#define AYB_BEAM_CFG_K         0x0034u
#define AYB_BEAM_CFG_SCALE     0x0038u
#define AYB_BEAM_CFG_TTD_LO    0x003Cu
#define AYB_BEAM_CFG_TTD_HI    0x0040u
#define AYB_BEAM_CFG_F         0x0050u /* 4 words */
#define AYB_BEAM_SHADOW_W      0x0100u /* 64 words */
#define AYB_BEAM_LIVE_W        0x0200u /* 64 words */
#define AYB_BEAM_CFG_QW        0x0300u /* 64 words */
#define AYB_BEAM_CFG_C         0x0400u /* 256 words, column j at 0x400 + 0x100 j */

#define AYB_BEAM_ADDR(beam, reg) (AYB_REG_BEAM_BASE * ((beam) + 1u) + (reg))
#define AYB_BEAM_WORD_ADDR(beam, window, index) (AYB_BEAM_ADDR((beam), (window)) + 4u * (index))
#define AYB_BEAM_CFG_C_ADDR(beam, col, index) \
  (AYB_BEAM_ADDR((beam), AYB_BEAM_CFG_C) + 0x100u * (col) + 4u * (index))

/* BEAM_CTRL */
#define AYB_BEAM_ENABLE_BIT   0
#define AYB_BEAM_ADAPTIVE_BIT 1

/* BEAM_STATUS */
#define AYB_BEAM_ST_LIVE_BIT        0
#define AYB_BEAM_ST_ARMED_BIT       1
#define AYB_BEAM_ST_AUTO_BIT        2
#define AYB_BEAM_ST_COMMIT_BIT      3
#define AYB_BEAM_ST_HOST_OWNS_BIT   4
#define AYB_BEAM_ST_SHADOW_BUSY_BIT 5

/* SCALE: exponent [5:0] two's complement, output shift [13:8] */
#define AYB_SCALE_EXP_LSB   0
#define AYB_SCALE_SHIFT_LSB 8

#define AYB_SCALE(exponent, shift) \
  ((((unsigned)(exponent) & 0x3Fu) << AYB_SCALE_EXP_LSB) | (((unsigned)(shift) & 0x3Fu) << AYB_SCALE_SHIFT_LSB))

/* LIMITS AND OTHER RESET VALUES */
#define AYB_WIN_INTERVAL_MIN 270
#define AYB_WIN_INTERVAL_RST 563
#define AYB_SWAP_OFFSET_MAX  28800
#define AYB_SWAP_OFFSET_RST  AYB_SWAP_OFFSET_MAX
#define AYB_BEAM_STATUS_RST  (1u << AYB_BEAM_ST_HOST_OWNS_BIT)
#define AYB_CFG_K_RST        1u

/* Complex word {Q, I} of 16-bit parts */
#define AYB_CPLX(re, im) ((((unsigned)(im) & 0xFFFFu) << 16) | ((unsigned)(re) & 0xFFFFu))

#endif
