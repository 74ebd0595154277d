// Complex calibration of one sample: products, combine, rounding and saturation.
module ayb_ingest_cal (
    input  wire        clk,
    input  wire [31:0] ing_sample_s1,
    input  wire [31:0] reg_cal,
    output reg  [31:0] ing_sample_s4,
    output reg         ing_sat_s4
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PROD_W = 2 * AYB_SAMPLE_W;
  localparam integer SUM_W = PROD_W + 1;
  localparam integer FLOOR_W = SUM_W - AYB_CAL_FRAC;
  localparam [AYB_SAMPLE_W-1:0] SAT_POS = {1'b0, {(AYB_SAMPLE_W - 1) {1'b1}}};
  localparam [AYB_SAMPLE_W-1:0] SAT_NEG = {1'b1, {(AYB_SAMPLE_W - 1) {1'b0}}};

  wire signed [AYB_SAMPLE_W-1:0] ing_i_s1 = ing_sample_s1[AYB_SAMPLE_W-1:0];
  wire signed [AYB_SAMPLE_W-1:0] ing_q_s1 = ing_sample_s1[AYB_CPLX_W-1:AYB_SAMPLE_W];
  wire signed [AYB_CAL_W-1:0] ing_cal_i = reg_cal[AYB_CAL_W-1:0];
  wire signed [AYB_CAL_W-1:0] ing_cal_q = reg_cal[AYB_CPLX_W-1:AYB_CAL_W];

  // PRODUCTS
  reg signed [PROD_W-1:0] ing_ii_s2;
  reg signed [PROD_W-1:0] ing_qq_s2;
  reg signed [PROD_W-1:0] ing_iq_s2;
  reg signed [PROD_W-1:0] ing_qi_s2;

  always @(posedge clk) begin
    ing_ii_s2 <= ing_i_s1 * ing_cal_i;
    ing_qq_s2 <= ing_q_s1 * ing_cal_q;
    ing_iq_s2 <= ing_i_s1 * ing_cal_q;
    ing_qi_s2 <= ing_q_s1 * ing_cal_i;
  end

  // COMPLEX COMBINE
  reg signed [SUM_W-1:0] ing_re_s3;
  reg signed [SUM_W-1:0] ing_im_s3;

  always @(posedge clk) begin
    ing_re_s3 <= {ing_ii_s2[PROD_W-1], ing_ii_s2} - {ing_qq_s2[PROD_W-1], ing_qq_s2};
    ing_im_s3 <= {ing_iq_s2[PROD_W-1], ing_iq_s2} + {ing_qi_s2[PROD_W-1], ing_qi_s2};
  end

  // ROUND HALF TO EVEN AND SATURATE
  // The increment is added to the low 16 bits of the floor only. The range
  // check therefore looks at the floor and the increment together: 32767 plus
  // one overflows, and -32769 plus one comes back into range.
  wire [FLOOR_W-1:0] ing_re_floor = ing_re_s3[SUM_W-1:AYB_CAL_FRAC];
  wire [FLOOR_W-1:0] ing_im_floor = ing_im_s3[SUM_W-1:AYB_CAL_FRAC];
  wire ing_re_inc = ing_re_s3[AYB_CAL_FRAC-1] &
      ((|ing_re_s3[AYB_CAL_FRAC-2:0]) | ing_re_s3[AYB_CAL_FRAC]);
  wire ing_im_inc = ing_im_s3[AYB_CAL_FRAC-1] &
      ((|ing_im_s3[AYB_CAL_FRAC-2:0]) | ing_im_s3[AYB_CAL_FRAC]);

  wire ing_re_top_ones = &ing_re_floor[FLOOR_W-2:AYB_SAMPLE_W];
  wire ing_re_low_ones = &ing_re_floor[AYB_SAMPLE_W-2:0];
  wire ing_re_pos = ~ing_re_floor[FLOOR_W-1] &
      ((|ing_re_floor[FLOOR_W-2:AYB_SAMPLE_W-1]) | (ing_re_low_ones & ing_re_inc));
  wire ing_re_neg = ing_re_floor[FLOOR_W-1] & ~(ing_re_top_ones & ing_re_floor[AYB_SAMPLE_W-1]) &
      ~(ing_re_top_ones & ing_re_low_ones & ing_re_inc);

  wire ing_im_top_ones = &ing_im_floor[FLOOR_W-2:AYB_SAMPLE_W];
  wire ing_im_low_ones = &ing_im_floor[AYB_SAMPLE_W-2:0];
  wire ing_im_pos = ~ing_im_floor[FLOOR_W-1] &
      ((|ing_im_floor[FLOOR_W-2:AYB_SAMPLE_W-1]) | (ing_im_low_ones & ing_im_inc));
  wire ing_im_neg = ing_im_floor[FLOOR_W-1] & ~(ing_im_top_ones & ing_im_floor[AYB_SAMPLE_W-1]) &
      ~(ing_im_top_ones & ing_im_low_ones & ing_im_inc);

  wire [AYB_SAMPLE_W-1:0] ing_re_round = ing_re_floor[AYB_SAMPLE_W-1:0] +
      {{(AYB_SAMPLE_W - 1) {1'b0}}, ing_re_inc};
  wire [AYB_SAMPLE_W-1:0] ing_im_round = ing_im_floor[AYB_SAMPLE_W-1:0] +
      {{(AYB_SAMPLE_W - 1) {1'b0}}, ing_im_inc};

  always @(posedge clk) begin
    ing_sample_s4[AYB_SAMPLE_W-1:0] <= ing_re_pos ? SAT_POS : ing_re_neg ? SAT_NEG : ing_re_round;
    ing_sample_s4[AYB_CPLX_W-1:AYB_SAMPLE_W] <= ing_im_pos ? SAT_POS :
        ing_im_neg ? SAT_NEG : ing_im_round;
    ing_sat_s4 <= ing_re_pos | ing_re_neg | ing_im_pos | ing_im_neg;
  end

endmodule
