// Solver float add and subtract with round half to even.
module ayb_fp_add (
    input  wire        clk,
    input  wire [31:0] a,
    input  wire [31:0] b,
    input  wire        sub,
    output wire [31:0] s
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = AYB_FP_SIG_W;
  localparam integer FRAC_W = AYB_FP_FRAC_W;
  localparam integer EXP_W = AYB_FP_EXP_W;
  localparam integer MAG_W = AYB_FP_W - 1;  // exponent and fraction
  localparam integer GUARD_W = 3;  // guard, round and sticky
  localparam integer EXT_W = SIG_W + GUARD_W;
  localparam integer SHIFT_W = 5;
  localparam integer WEXP_W = EXP_W + 2;  // signed working exponent
  localparam [EXP_W-1:0] EXP_NF = AYB_FP_EXP_NF[EXP_W-1:0];
  localparam [WEXP_W-1:0] EXP_MAX = AYB_FP_EXP_MAX[WEXP_W-1:0];

  // UNPACK
  wire               add_live_a = (a[FRAC_W+:EXP_W] != 0);
  wire               add_live_b = (b[FRAC_W+:EXP_W] != 0);
  wire [  MAG_W-1:0] add_mag_a = add_live_a ? a[MAG_W-1:0] : {MAG_W{1'b0}};
  wire [  MAG_W-1:0] add_mag_b = add_live_b ? b[MAG_W-1:0] : {MAG_W{1'b0}};
  wire               add_sign_a = a[AYB_FP_W-1];
  wire               add_sign_b = b[AYB_FP_W-1] ^ sub;
  wire               add_nf = (a[FRAC_W+:EXP_W] == EXP_NF) | (b[FRAC_W+:EXP_W] == EXP_NF);

  // STAGE 1: ORDER BY MAGNITUDE
  wire               add_swap = (add_mag_b > add_mag_a);
  wire [  MAG_W-1:0] add_large = add_swap ? add_mag_b : add_mag_a;
  wire [  MAG_W-1:0] add_small = add_swap ? add_mag_a : add_mag_b;
  wire [  EXP_W-1:0] add_diff_ab = add_mag_a[FRAC_W+:EXP_W] - add_mag_b[FRAC_W+:EXP_W];
  wire [  EXP_W-1:0] add_diff_ba = add_mag_b[FRAC_W+:EXP_W] - add_mag_a[FRAC_W+:EXP_W];
  wire [  EXP_W-1:0] add_diff = add_swap ? add_diff_ba : add_diff_ab;

  reg  [  EXP_W-1:0] add_exp_s1;
  reg  [  SIG_W-1:0] add_sig_large_s1;
  reg  [  SIG_W-1:0] add_sig_small_s1;
  reg  [SHIFT_W-1:0] add_shift_s1;
  reg                add_sign_s1;
  reg                add_sub_s1;
  reg                add_nf_s1;

  // Distances of 28 and more leave only the sticky bit, so the clamp at 31 is safe.
  always @(posedge clk) begin
    add_exp_s1 <= add_large[FRAC_W+:EXP_W];
    add_sig_large_s1 <= {add_large[FRAC_W+:EXP_W] != 0, add_large[FRAC_W-1:0]};
    add_sig_small_s1 <= {add_small[FRAC_W+:EXP_W] != 0, add_small[FRAC_W-1:0]};
    add_shift_s1 <= (add_diff[EXP_W-1:SHIFT_W] != 0) ? {SHIFT_W{1'b1}} : add_diff[SHIFT_W-1:0];
    add_sign_s1 <= add_swap ? add_sign_b : add_sign_a;
    add_sub_s1 <= add_sign_a ^ add_sign_b;
    add_nf_s1 <= add_nf;
  end

  // STAGE 2: ALIGN AND ADD
  wire [EXT_W-1:0] add_small_ext = {add_sig_small_s1, {GUARD_W{1'b0}}};
  wire [EXT_W-1:0] add_shifted = add_small_ext >> add_shift_s1;
  wire [EXT_W-1:0] add_lost_mask = ~({EXT_W{1'b1}} << add_shift_s1);
  wire add_lost = |(add_small_ext & add_lost_mask);
  wire [EXT_W:0] add_aligned = {1'b0, add_shifted[EXT_W-1:1], add_shifted[0] | add_lost};
  wire [EXT_W:0] add_large_ext = {1'b0, add_sig_large_s1, {GUARD_W{1'b0}}};
  wire [EXT_W:0] add_operand = add_aligned ^ {(EXT_W + 1) {add_sub_s1}};

  reg [EXT_W:0] add_sum_s2;
  reg [EXP_W-1:0] add_exp_s2;
  reg add_sign_s2;
  reg add_nf_s2;

  always @(posedge clk) begin
    add_sum_s2  <= add_large_ext + add_operand + {{EXT_W{1'b0}}, add_sub_s1};
    add_exp_s2  <= add_exp_s1;
    add_sign_s2 <= add_sign_s1;
    add_nf_s2   <= add_nf_s1;
  end

  // STAGE 3: NORMALIZE
  wire [EXT_W-1:0] add_left;
  wire [SHIFT_W-1:0] add_lead_zeros;
  wire add_sum_zero;

  ayb_fp_norm #(
      .WIDTH  (EXT_W),
      .COUNT_W(SHIFT_W)
  ) u_norm (
      .value     (add_sum_s2[EXT_W-1:0]),
      .normalized(add_left),
      .count     (add_lead_zeros),
      .zero      (add_sum_zero)
  );

  wire add_carry = add_sum_s2[EXT_W];
  wire [EXT_W-1:0] add_right = {add_sum_s2[EXT_W:2], add_sum_s2[1] | add_sum_s2[0]};
  wire [WEXP_W-1:0] add_exp_right = {2'b00, add_exp_s2} + 1'b1;
  wire [WEXP_W-1:0] add_exp_left = {2'b00, add_exp_s2} - {{(WEXP_W - SHIFT_W) {1'b0}}, add_lead_zeros};

  reg [EXT_W-1:0] add_norm_s3;
  reg [WEXP_W-1:0] add_exp_s3;
  reg add_zero_s3;
  reg add_sign_s3;
  reg add_nf_s3;

  always @(posedge clk) begin
    add_norm_s3 <= add_carry ? add_right : add_left;
    add_exp_s3  <= add_carry ? add_exp_right : add_exp_left;
    add_zero_s3 <= ~add_carry & add_sum_zero;
    add_sign_s3 <= add_sign_s2;
    add_nf_s3   <= add_nf_s2;
  end

  // STAGE 4: ROUND AND PACK
  wire [SIG_W-1:0] add_sig = add_norm_s3[EXT_W-1-:SIG_W];
  wire add_round = add_norm_s3[GUARD_W-1];
  wire add_sticky = |add_norm_s3[GUARD_W-2:0];
  wire add_inc = add_round & (add_sticky | add_sig[0]);
  wire [SIG_W:0] add_rounded = {1'b0, add_sig} + {{SIG_W{1'b0}}, add_inc};
  wire [WEXP_W-1:0] add_exp = add_exp_s3 + {{(WEXP_W - 1) {1'b0}}, add_rounded[SIG_W]};
  wire add_under = add_exp[WEXP_W-1] | (add_exp == 0);
  wire add_over = ~add_exp[WEXP_W-1] & (add_exp > EXP_MAX);

  reg [AYB_FP_W-1:0] add_s_s4;

  always @(posedge clk) begin
    if (add_nf_s3 | add_over) begin
      add_s_s4 <= AYB_FP_NONFINITE;
    end else if (add_zero_s3 | add_under) begin
      add_s_s4 <= AYB_FP_ZERO;
    end else begin
      add_s_s4 <= {add_sign_s3, add_exp[EXP_W-1:0], add_rounded[FRAC_W-1:0]};
    end
  end

  assign s = add_s_s4;

endmodule
