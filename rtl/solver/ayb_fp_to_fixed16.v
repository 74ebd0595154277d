// Solver float to 16-bit two's complement with rounding and saturation.
module ayb_fp_to_fixed16 (
    input  wire               clk,
    input  wire        [31:0] a,
    input  wire signed [ 7:0] shift,
    output wire        [15:0] q,
    output wire               range_err
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SIG_W = AYB_FP_SIG_W;
  localparam integer FRAC_W = AYB_FP_FRAC_W;
  localparam integer EXP_W = AYB_FP_EXP_W;
  localparam integer SHIFT_W = 8;
  localparam integer DIST_W = 10;  // signed right-shift distance
  localparam integer OUT_W = 16;
  localparam integer MAG_W = OUT_W + 1;
  localparam integer TAIL_W = SIG_W;  // bits below the binary point after a shift
  localparam integer EXT_W = SIG_W + TAIL_W;
  localparam integer AMOUNT_W = 5;
  localparam [EXP_W-1:0] EXP_NF = AYB_FP_EXP_NF[EXP_W-1:0];
  // A significand is an integer times 2^(e - 87), so 87 is the bias plus the fraction width.
  localparam integer BASE_DIST = AYB_FP_BIAS + FRAC_W;
  localparam integer MIN_DIST = OUT_W - 7;  // nearer distances always saturate
  localparam [DIST_W-1:0] DIST_BASE = BASE_DIST[DIST_W-1:0];
  localparam [DIST_W-1:0] DIST_MIN = MIN_DIST[DIST_W-1:0];
  localparam [MAG_W-1:0] POS_LIMIT = (1 << (OUT_W - 1)) - 1;
  localparam [MAG_W-1:0] NEG_LIMIT = 1 << (OUT_W - 1);

  // STAGE 1: UNPACK AND DISTANCE
  wire [ EXP_W-1:0] tof_exp = a[FRAC_W+:EXP_W];

  reg  [ SIG_W-1:0] tof_sig_s1;
  reg  [DIST_W-1:0] tof_dist_s1;
  reg               tof_sign_s1;
  reg               tof_zero_s1;
  reg               tof_nf_s1;

  always @(posedge clk) begin
    tof_sig_s1 <= {1'b1, a[FRAC_W-1:0]};
    tof_dist_s1 <= DIST_BASE - {{(DIST_W - EXP_W) {1'b0}}, tof_exp}
                 - {{(DIST_W - SHIFT_W) {shift[SHIFT_W-1]}}, shift};
    tof_sign_s1 <= a[AYB_FP_W-1];
    tof_zero_s1 <= (tof_exp == 0);
    tof_nf_s1 <= (tof_exp == EXP_NF);
  end

  // STAGE 2: SHIFT AND ROUND
  // Distances of 26 and more leave a value below one half, so the clamp at 31 is safe.
  wire tof_near = tof_dist_s1[DIST_W-1] | (tof_dist_s1 < DIST_MIN);
  wire [AMOUNT_W-1:0] tof_amount = (tof_dist_s1[DIST_W-2:AMOUNT_W] != 0) ? {AMOUNT_W{1'b1}}
                                                                         : tof_dist_s1[AMOUNT_W-1:0];
  wire [EXT_W-1:0] tof_shifted = {tof_sig_s1, {TAIL_W{1'b0}}} >> tof_amount;
  wire [OUT_W-1:0] tof_integer = tof_shifted[TAIL_W+:OUT_W];
  wire tof_round = tof_shifted[TAIL_W-1];
  wire tof_sticky = |tof_shifted[TAIL_W-2:0];
  wire tof_inc = tof_round & (tof_sticky | tof_integer[0]);

  reg [MAG_W-1:0] tof_mag_s2;
  reg tof_near_s2;
  reg tof_sign_s2;
  reg tof_zero_s2;
  reg tof_nf_s2;

  always @(posedge clk) begin
    tof_mag_s2  <= {1'b0, tof_integer} + {{OUT_W{1'b0}}, tof_inc};
    tof_near_s2 <= tof_near;
    tof_sign_s2 <= tof_sign_s1;
    tof_zero_s2 <= tof_zero_s1;
    tof_nf_s2   <= tof_nf_s1;
  end

  // STAGE 3: SATURATE AND SIGN
  wire             tof_sat = tof_near_s2 | (tof_mag_s2 > (tof_sign_s2 ? NEG_LIMIT : POS_LIMIT));
  wire [OUT_W-1:0] tof_negated = ~tof_mag_s2[OUT_W-1:0] + 1'b1;

  reg  [OUT_W-1:0] tof_q_s3;
  reg              tof_err_s3;

  always @(posedge clk) begin
    if (tof_nf_s2 | tof_zero_s2) begin
      tof_q_s3 <= {OUT_W{1'b0}};
    end else if (tof_sat) begin
      tof_q_s3 <= tof_sign_s2 ? NEG_LIMIT[OUT_W-1:0] : POS_LIMIT[OUT_W-1:0];
    end else begin
      tof_q_s3 <= tof_sign_s2 ? tof_negated : tof_mag_s2[OUT_W-1:0];
    end
    tof_err_s3 <= tof_nf_s2 | (tof_sat & ~tof_zero_s2);
  end

  assign q = tof_q_s3;
  assign range_err = tof_err_s3;

endmodule
