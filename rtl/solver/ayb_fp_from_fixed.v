// Two's complement fixed point to solver float, scaled by a power of two.
module ayb_fp_from_fixed (
    input  wire               clk,
    input  wire        [55:0] value,
    input  wire signed [ 7:0] scale,
    output wire        [31:0] f
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VALUE_W = 56;
  localparam integer HALF_W = VALUE_W / 2;
  localparam integer COUNT_W = 6;
  localparam integer SCALE_W = 8;
  localparam integer SIG_W = AYB_FP_SIG_W;
  localparam integer FRAC_W = AYB_FP_FRAC_W;
  localparam integer EXP_W = AYB_FP_EXP_W;
  localparam integer WEXP_W = EXP_W + 3;  // signed working exponent
  localparam integer TAIL_W = VALUE_W - SIG_W;  // round bit and sticky bits
  localparam [WEXP_W-1:0] EXP_MAX = AYB_FP_EXP_MAX[WEXP_W-1:0];
  localparam integer TOP_EXP = AYB_FP_BIAS + VALUE_W - 1;  // exponent field of bit 55
  localparam [WEXP_W-1:0] EXP_TOP = TOP_EXP[WEXP_W-1:0];

  // STAGE 1: MAGNITUDE HALVES
  // Both candidates for the high half are formed here, so stage 2 only selects one.
  wire               cvt_sign = value[VALUE_W-1];
  wire [ HALF_W-1:0] cvt_low_flip = value[HALF_W-1:0] ^ {HALF_W{cvt_sign}};
  wire [ HALF_W-1:0] cvt_high_flip = value[VALUE_W-1:HALF_W] ^ {HALF_W{cvt_sign}};

  reg  [ HALF_W-1:0] cvt_low_s1;
  reg                cvt_carry_s1;
  reg  [ HALF_W-1:0] cvt_high_s1;
  reg  [ HALF_W-1:0] cvt_high_inc_s1;
  reg                cvt_sign_s1;
  reg  [SCALE_W-1:0] cvt_scale_s1;

  always @(posedge clk) begin
    {cvt_carry_s1, cvt_low_s1} <= {1'b0, cvt_low_flip} + {{HALF_W{1'b0}}, cvt_sign};
    cvt_high_s1 <= cvt_high_flip;
    cvt_high_inc_s1 <= cvt_high_flip + 1'b1;
    cvt_sign_s1 <= cvt_sign;
    cvt_scale_s1 <= scale;
  end

  // STAGE 2: HIGH HALF AND NORMALIZE
  wire [ HALF_W-1:0] cvt_high = cvt_carry_s1 ? cvt_high_inc_s1 : cvt_high_s1;
  wire [VALUE_W-1:0] cvt_left;
  wire [COUNT_W-1:0] cvt_lead_zeros;
  wire               cvt_value_zero;

  ayb_fp_norm #(
      .WIDTH  (VALUE_W),
      .COUNT_W(COUNT_W)
  ) u_norm (
      .value     ({cvt_high, cvt_low_s1}),
      .normalized(cvt_left),
      .count     (cvt_lead_zeros),
      .zero      (cvt_value_zero)
  );

  reg [VALUE_W-1:0] cvt_norm_s2;
  reg [COUNT_W-1:0] cvt_lead_zeros_s2;
  reg               cvt_zero_s2;
  reg               cvt_sign_s2;
  reg [SCALE_W-1:0] cvt_scale_s2;

  always @(posedge clk) begin
    cvt_norm_s2 <= cvt_left;
    cvt_lead_zeros_s2 <= cvt_lead_zeros;
    cvt_zero_s2 <= cvt_value_zero;
    cvt_sign_s2 <= cvt_sign_s1;
    cvt_scale_s2 <= cvt_scale_s1;
  end

  // STAGE 3: ROUND AND PACK
  wire [SIG_W-1:0] cvt_sig = cvt_norm_s2[VALUE_W-1-:SIG_W];
  wire cvt_round = cvt_norm_s2[TAIL_W-1];
  wire cvt_sticky = |cvt_norm_s2[TAIL_W-2:0];
  wire cvt_inc = cvt_round & (cvt_sticky | cvt_sig[0]);
  wire [SIG_W:0] cvt_rounded = {1'b0, cvt_sig} + {{SIG_W{1'b0}}, cvt_inc};
  wire [WEXP_W-1:0] cvt_exp = EXP_TOP
                            + {{(WEXP_W - SCALE_W) {cvt_scale_s2[SCALE_W-1]}}, cvt_scale_s2}
                            - {{(WEXP_W - COUNT_W) {1'b0}}, cvt_lead_zeros_s2}
                            + {{(WEXP_W - 1) {1'b0}}, cvt_rounded[SIG_W]};
  wire cvt_under = cvt_exp[WEXP_W-1] | (cvt_exp == 0);
  wire cvt_over = ~cvt_exp[WEXP_W-1] & (cvt_exp > EXP_MAX);

  reg [AYB_FP_W-1:0] cvt_f_s3;

  always @(posedge clk) begin
    if (cvt_zero_s2 | cvt_under) begin
      cvt_f_s3 <= AYB_FP_ZERO;
    end else if (cvt_over) begin
      cvt_f_s3 <= AYB_FP_NONFINITE;
    end else begin
      cvt_f_s3 <= {cvt_sign_s2, cvt_exp[EXP_W-1:0], cvt_rounded[FRAC_W-1:0]};
    end
  end

  assign f = cvt_f_s3;

endmodule
