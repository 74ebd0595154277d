// Reciprocal square root by a seed table and two Newton steps in solver float.
module ayb_fp_rsqrt (
    input  wire        clk,
    input  wire [31:0] a,
    output wire [31:0] r
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = AYB_FP_W;
  localparam integer FRAC_W = AYB_FP_FRAC_W;
  localparam integer EXP_W = AYB_FP_EXP_W;
  localparam integer SEED_W = 9;
  localparam integer INDEX_W = 7;
  localparam integer STEP_LAT = 3 * AYB_FP_MUL_LAT + AYB_FP_ADD_LAT;
  localparam integer PAD_LAT = AYB_FP_RSQRT_LAT - 2 * STEP_LAT - 2;
  localparam [EXP_W-1:0] EXP_NF = AYB_FP_EXP_NF[EXP_W-1:0];
  localparam integer HALF_EXP = AYB_FP_BIAS - 1;  // exponent field of [0.5, 1)
  localparam integer BASE_SCALE = HALF_EXP / 2;
  localparam [EXP_W-1:0] EXP_HALF = HALF_EXP[EXP_W-1:0];
  localparam [EXP_W-1:0] SCALE_BASE = BASE_SCALE[EXP_W-1:0];

  // STAGE 1: SEED AND HALF OPERAND
  // The operand is split as m * 2^(2k) with m in [1, 4), and the Newton steps run on m
  // so that no intermediate leaves the exponent range. An even exponent field gives m >= 2.
  wire [EXP_W-1:0] rsq_exp = a[FRAC_W+:EXP_W];
  wire rsq_odd = ~rsq_exp[0];
  wire [EXP_W-1:0] rsq_scale = {1'b0, rsq_exp[EXP_W-1:1]} - SCALE_BASE - {{(EXP_W - 1) {1'b0}}, rsq_odd};
  wire [SEED_W-1:0] rsq_seed;

  ayb_fp_rsqrt_seed u_seed (
      .index({rsq_odd, a[FRAC_W-1-:INDEX_W-1]}),
      .seed (rsq_seed)
  );

  reg [W-1:0] rsq_y0_s1;
  reg [W-1:0] rsq_half_s1;
  reg [EXP_W-1:0] rsq_scale_s1;
  reg rsq_bad_s1;

  always @(posedge clk) begin
    rsq_y0_s1 <= {1'b0, EXP_HALF, rsq_seed, {(FRAC_W - SEED_W) {1'b0}}};
    rsq_half_s1 <= {1'b0, EXP_HALF + {{(EXP_W - 1) {1'b0}}, rsq_odd}, a[FRAC_W-1:0]};
    rsq_scale_s1 <= rsq_scale;
    rsq_bad_s1 <= a[W-1] | (rsq_exp == 0) | (rsq_exp == EXP_NF);
  end

  // NEWTON STEPS
  wire [W-1:0] rsq_y1;
  wire [W-1:0] rsq_y2;

  ayb_fp_rsqrt_step u_step_1 (
      .clk (clk),
      .y   (rsq_y0_s1),
      .half(rsq_half_s1),
      .next(rsq_y1)
  );

  wire [W-1:0] rsq_half_step_2;

  ayb_fp_delay #(
      .WIDTH(W),
      .DEPTH(STEP_LAT)
  ) u_half_delay (
      .clk (clk),
      .din (rsq_half_s1),
      .dout(rsq_half_step_2)
  );

  ayb_fp_rsqrt_step u_step_2 (
      .clk (clk),
      .y   (rsq_y1),
      .half(rsq_half_step_2),
      .next(rsq_y2)
  );

  // SCALE AND PACK
  wire [EXP_W-1:0] rsq_scale_out;
  wire rsq_bad;

  ayb_fp_delay #(
      .WIDTH(EXP_W + 1),
      .DEPTH(2 * STEP_LAT)
  ) u_scale_delay (
      .clk (clk),
      .din ({rsq_scale_s1, rsq_bad_s1}),
      .dout({rsq_scale_out, rsq_bad})
  );

  // The seed and both steps keep y2 in [0.5, 1], so the scaled exponent stays in range.
  wire [EXP_W-1:0] rsq_exp_out = rsq_y2[FRAC_W+:EXP_W] - rsq_scale_out;

  reg [W-1:0] rsq_r_s28;

  always @(posedge clk) begin
    if (rsq_bad) begin
      rsq_r_s28 <= AYB_FP_NONFINITE;
    end else begin
      rsq_r_s28 <= {rsq_y2[W-1], rsq_exp_out[EXP_W-1:0], rsq_y2[FRAC_W-1:0]};
    end
  end

  ayb_fp_delay #(
      .WIDTH(W),
      .DEPTH(PAD_LAT)
  ) u_pad_delay (
      .clk (clk),
      .din (rsq_r_s28),
      .dout(r)
  );

endmodule
