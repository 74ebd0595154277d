// One complex multiply-accumulate lane of the covariance estimator.
module ayb_cov_mac (
    input  wire        clk,
    input  wire [31:0] cov_x_p0,
    input  wire [31:0] cov_y_p0,
    input  wire        cov_first_load_p2,
    input  wire        cov_pair_load_p2,
    input  wire        cov_pair_zero_p2,
    input  wire        cov_lo_load_p3,
    input  wire        cov_hi_load_p4,
    input  wire        cov_fresh_p3,
    input  wire        cov_fresh_p4,
    input  wire [95:0] cov_old_word,       // stored entry, valid in p3 only
    output wire [95:0] cov_sum_p5
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer COMB_W = AYB_PROD_W + 1;
  localparam integer PAIR_W = AYB_PROD_W + 2;
  localparam integer LO_W = AYB_ACC_W / 2;
  localparam integer HI_W = AYB_ACC_W - LO_W;
  localparam integer PAIR_HI_W = PAIR_W - LO_W;

  // OPERANDS
  wire signed [AYB_SAMPLE_W-1:0] cov_a = cov_x_p0[AYB_SAMPLE_W-1:0];
  wire signed [AYB_SAMPLE_W-1:0] cov_b = cov_x_p0[AYB_CPLX_W-1:AYB_SAMPLE_W];
  wire signed [AYB_SAMPLE_W-1:0] cov_c = cov_y_p0[AYB_SAMPLE_W-1:0];
  wire signed [AYB_SAMPLE_W-1:0] cov_d = cov_y_p0[AYB_CPLX_W-1:AYB_SAMPLE_W];

  // PRODUCTS, x conj(y) = (ac + bd) + j(bc - ad)
  reg signed  [  AYB_PROD_W-1:0] cov_ac_p1;
  reg signed  [  AYB_PROD_W-1:0] cov_bd_p1;
  reg signed  [  AYB_PROD_W-1:0] cov_bc_p1;
  reg signed  [  AYB_PROD_W-1:0] cov_ad_p1;

  always @(posedge clk) begin
    cov_ac_p1 <= cov_a * cov_c;
    cov_bd_p1 <= cov_b * cov_d;
    cov_bc_p1 <= cov_b * cov_c;
    cov_ad_p1 <= cov_a * cov_d;
  end

  // COMPLEX COMBINE
  reg [COMB_W-1:0] cov_re_p2;
  reg [COMB_W-1:0] cov_im_p2;

  always @(posedge clk) begin
    cov_re_p2 <= {cov_ac_p1[AYB_PROD_W-1], cov_ac_p1} + {cov_bd_p1[AYB_PROD_W-1], cov_bd_p1};
    cov_im_p2 <= {cov_bc_p1[AYB_PROD_W-1], cov_bc_p1} - {cov_ad_p1[AYB_PROD_W-1], cov_ad_p1};
  end

  // PAIR SUM
  reg [COMB_W-1:0] cov_first_re_p3;
  reg [COMB_W-1:0] cov_first_im_p3;
  reg [PAIR_W-1:0] cov_pair_re_p3;
  reg [PAIR_W-1:0] cov_pair_im_p3;

  always @(posedge clk) begin
    if (cov_first_load_p2) begin
      cov_first_re_p3 <= cov_re_p2;
      cov_first_im_p3 <= cov_im_p2;
    end
    if (cov_pair_load_p2) begin
      if (cov_pair_zero_p2) begin
        cov_pair_re_p3 <= {PAIR_W{1'b0}};
        cov_pair_im_p3 <= {PAIR_W{1'b0}};
      end else begin
        cov_pair_re_p3 <= {cov_first_re_p3[COMB_W-1], cov_first_re_p3} +
            {cov_re_p2[COMB_W-1], cov_re_p2};
        cov_pair_im_p3 <= {cov_first_im_p3[COMB_W-1], cov_first_im_p3} +
            {cov_im_p2[COMB_W-1], cov_im_p2};
      end
    end
  end

  // ACCUMULATE, LOW HALF
  // The first pair of a window takes zero in place of the stored word.
  wire [LO_W-1:0] cov_old_re_lo = cov_fresh_p3 ? {LO_W{1'b0}} : cov_old_word[LO_W-1:0];
  wire [LO_W-1:0] cov_old_im_lo = cov_fresh_p3 ? {LO_W{1'b0}} :
      cov_old_word[AYB_ACC_W+LO_W-1:AYB_ACC_W];

  reg [LO_W:0] cov_lo_re_p4;  // carry in the top bit
  reg [LO_W:0] cov_lo_im_p4;

  always @(posedge clk) begin
    if (cov_lo_load_p3) begin
      cov_lo_re_p4 <= {1'b0, cov_old_re_lo} + {1'b0, cov_pair_re_p3[LO_W-1:0]};
      cov_lo_im_p4 <= {1'b0, cov_old_im_lo} + {1'b0, cov_pair_im_p3[LO_W-1:0]};
    end
  end

  // STORED HIGH HALVES
  // The RAM port takes the write-back of the previous row in p3, which changes
  // its read data, so the high halves are kept here for p4.
  reg [HI_W-1:0] cov_stored_re_hi_p4;
  reg [HI_W-1:0] cov_stored_im_hi_p4;

  always @(posedge clk) begin
    if (cov_lo_load_p3) begin
      cov_stored_re_hi_p4 <= cov_old_word[AYB_ACC_W-1:LO_W];
      cov_stored_im_hi_p4 <= cov_old_word[2*AYB_ACC_W-1:AYB_ACC_W+LO_W];
    end
  end

  // ACCUMULATE, HIGH HALF
  wire [HI_W-1:0] cov_old_re_hi = cov_fresh_p4 ? {HI_W{1'b0}} : cov_stored_re_hi_p4;
  wire [HI_W-1:0] cov_old_im_hi = cov_fresh_p4 ? {HI_W{1'b0}} : cov_stored_im_hi_p4;
  wire [HI_W-1:0] cov_pair_re_hi = {
    {(HI_W - PAIR_HI_W) {cov_pair_re_p3[PAIR_W-1]}}, cov_pair_re_p3[PAIR_W-1:LO_W]
  };
  wire [HI_W-1:0] cov_pair_im_hi = {
    {(HI_W - PAIR_HI_W) {cov_pair_im_p3[PAIR_W-1]}}, cov_pair_im_p3[PAIR_W-1:LO_W]
  };

  reg [HI_W-1:0] cov_hi_re_p5;
  reg [HI_W-1:0] cov_hi_im_p5;

  always @(posedge clk) begin
    if (cov_hi_load_p4) begin
      cov_hi_re_p5 <= cov_old_re_hi + cov_pair_re_hi + {{(HI_W - 1) {1'b0}}, cov_lo_re_p4[LO_W]};
      cov_hi_im_p5 <= cov_old_im_hi + cov_pair_im_hi + {{(HI_W - 1) {1'b0}}, cov_lo_im_p4[LO_W]};
    end
  end

  assign cov_sum_p5 = {cov_hi_im_p5, cov_lo_im_p4[LO_W-1:0], cov_hi_re_p5, cov_lo_re_p4[LO_W-1:0]};

endmodule
