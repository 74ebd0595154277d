// Solver float multiply with round half to even.
module ayb_fp_mul (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    output wire [31:0] p
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = AYB_FP_SIG_W;
  localparam integer FRAC_W = AYB_FP_FRAC_W;
  localparam integer EXP_W = AYB_FP_EXP_W;
  localparam integer WEXP_W = EXP_W + 3;  // signed working exponent
  localparam integer LOW_W = 16;  // low slice of a significand
  localparam integer HIGH_W = SIG_W - LOW_W;
  localparam integer PROD_W = 2 * SIG_W;
  localparam integer UPPER_W = PROD_W - LOW_W;  // product bits above the low slice
  localparam [EXP_W-1:0] EXP_NF = AYB_FP_EXP_NF[EXP_W-1:0];
  localparam [WEXP_W-1:0] EXP_MAX = AYB_FP_EXP_MAX[WEXP_W-1:0];
  localparam [WEXP_W-1:0] BIAS = AYB_FP_BIAS[WEXP_W-1:0];

  // UNPACK
  wire [   EXP_W-1:0] mul_exp_a = a[FRAC_W+:EXP_W];
  wire [   EXP_W-1:0] mul_exp_b = b[FRAC_W+:EXP_W];
  wire [   SIG_W-1:0] mul_sig_a = {1'b1, a[FRAC_W-1:0]};
  wire [   SIG_W-1:0] mul_sig_b = {1'b1, b[FRAC_W-1:0]};
  wire                mul_nf = (mul_exp_a == EXP_NF) | (mul_exp_b == EXP_NF);
  wire                mul_zero = (mul_exp_a == 0) | (mul_exp_b == 0);
  wire [  WEXP_W-1:0] mul_exp_sum = {3'b000, mul_exp_a} + {3'b000, mul_exp_b} - BIAS;

  // STAGE 1: PARTIAL PRODUCTS
  reg  [ 2*LOW_W-1:0] mul_pp_ll_s1;
  reg  [   SIG_W-1:0] mul_pp_hl_s1;
  reg  [   SIG_W-1:0] mul_pp_lh_s1;
  reg  [2*HIGH_W-1:0] mul_pp_hh_s1;
  reg  [  WEXP_W-1:0] mul_exp_s1;
  reg                 mul_sign_s1;
  reg                 mul_nf_s1;
  reg                 mul_zero_s1;

  always @(posedge clk) begin
    mul_pp_ll_s1 <= mul_sig_a[LOW_W-1:0] * mul_sig_b[LOW_W-1:0];
    mul_pp_hl_s1 <= mul_sig_a[SIG_W-1:LOW_W] * mul_sig_b[LOW_W-1:0];
    mul_pp_lh_s1 <= mul_sig_a[LOW_W-1:0] * mul_sig_b[SIG_W-1:LOW_W];
    mul_pp_hh_s1 <= mul_sig_a[SIG_W-1:LOW_W] * mul_sig_b[SIG_W-1:LOW_W];
    mul_exp_s1 <= mul_exp_sum;
    mul_sign_s1 <= a[AYB_FP_W-1] ^ b[AYB_FP_W-1];
    mul_nf_s1 <= mul_nf;
    mul_zero_s1 <= mul_zero;
  end

  // STAGE 2: CARRY-SAVE SUM AND ONE ADD
  wire [UPPER_W-1:0] mul_term_0 = {{(UPPER_W - LOW_W) {1'b0}}, mul_pp_ll_s1[2*LOW_W-1:LOW_W]};
  wire [UPPER_W-1:0] mul_term_1 = {{(UPPER_W - SIG_W) {1'b0}}, mul_pp_hl_s1};
  wire [UPPER_W-1:0] mul_term_2 = {{(UPPER_W - SIG_W) {1'b0}}, mul_pp_lh_s1};
  wire [UPPER_W-1:0] mul_term_3 = {mul_pp_hh_s1, {LOW_W{1'b0}}};

  wire [UPPER_W-1:0] mul_csa_sum_0 = mul_term_0 ^ mul_term_1 ^ mul_term_2;
  wire [UPPER_W-1:0] mul_csa_carry_0 = {
    (mul_term_0[UPPER_W-2:0] & mul_term_1[UPPER_W-2:0])
        | (mul_term_0[UPPER_W-2:0] & mul_term_2[UPPER_W-2:0])
        | (mul_term_1[UPPER_W-2:0] & mul_term_2[UPPER_W-2:0]),
    1'b0
  };
  wire [UPPER_W-1:0] mul_csa_sum_1 = mul_csa_sum_0 ^ mul_csa_carry_0 ^ mul_term_3;
  wire [UPPER_W-1:0] mul_csa_carry_1 = {
    (mul_csa_sum_0[UPPER_W-2:0] & mul_csa_carry_0[UPPER_W-2:0])
        | (mul_csa_sum_0[UPPER_W-2:0] & mul_term_3[UPPER_W-2:0])
        | (mul_csa_carry_0[UPPER_W-2:0] & mul_term_3[UPPER_W-2:0]),
    1'b0
  };

  reg [PROD_W-1:0] mul_prod_s2;
  reg [WEXP_W-1:0] mul_exp_s2;
  reg mul_sign_s2;
  reg mul_nf_s2;
  reg mul_zero_s2;

  always @(posedge clk) begin
    mul_prod_s2 <= {mul_csa_sum_1 + mul_csa_carry_1, mul_pp_ll_s1[LOW_W-1:0]};
    mul_exp_s2  <= mul_exp_s1;
    mul_sign_s2 <= mul_sign_s1;
    mul_nf_s2   <= mul_nf_s1;
    mul_zero_s2 <= mul_zero_s1;
  end

  // STAGE 3: ROUND AND PACK
  wire mul_top = mul_prod_s2[PROD_W-1];  // product in [2, 4)
  wire [SIG_W-1:0] mul_sig = mul_top ? mul_prod_s2[PROD_W-1-:SIG_W] : mul_prod_s2[PROD_W-2-:SIG_W];
  wire mul_round = mul_top ? mul_prod_s2[SIG_W-1] : mul_prod_s2[SIG_W-2];
  wire mul_sticky = mul_top ? |mul_prod_s2[SIG_W-2:0] : |mul_prod_s2[SIG_W-3:0];
  wire mul_inc = mul_round & (mul_sticky | mul_sig[0]);
  wire [SIG_W:0] mul_rounded = {1'b0, mul_sig} + {{SIG_W{1'b0}}, mul_inc};
  wire [WEXP_W-1:0] mul_exp = mul_exp_s2 + {{(WEXP_W - 1) {1'b0}}, mul_top}
                            + {{(WEXP_W - 1) {1'b0}}, mul_rounded[SIG_W]};
  wire mul_under = mul_exp[WEXP_W-1] | (mul_exp == 0);
  wire mul_over = ~mul_exp[WEXP_W-1] & (mul_exp > EXP_MAX);

  reg [AYB_FP_W-1:0] mul_p_s3;

  always @(posedge clk) begin
    if (mul_nf_s2 | mul_over) begin
      mul_p_s3 <= AYB_FP_NONFINITE;
    end else if (mul_zero_s2 | mul_under) begin
      mul_p_s3 <= AYB_FP_ZERO;
    end else begin
      mul_p_s3 <= {mul_sign_s2, mul_exp[EXP_W-1:0], mul_rounded[FRAC_W-1:0]};
    end
  end

  assign p = mul_p_s3;

endmodule
