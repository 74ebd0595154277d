// Complex product conj(w) x of one space-time tap in two stages.
module ayb_cmb_prod (
    input  wire        clk,
    input  wire [31:0] cmb_weight_s7,
    input  wire [31:0] cmb_sample_s7,
    output reg  [32:0] cmb_re_s9,
    output reg  [32:0] cmb_im_s9
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  wire signed [AYB_WEIGHT_W-1:0] cmb_w_re = cmb_weight_s7[AYB_WEIGHT_W-1:0];
  wire signed [AYB_WEIGHT_W-1:0] cmb_w_im = cmb_weight_s7[2*AYB_WEIGHT_W-1:AYB_WEIGHT_W];
  wire signed [AYB_SAMPLE_W-1:0] cmb_x_re = cmb_sample_s7[AYB_SAMPLE_W-1:0];
  wire signed [AYB_SAMPLE_W-1:0] cmb_x_im = cmb_sample_s7[2*AYB_SAMPLE_W-1:AYB_SAMPLE_W];

  // PRODUCTS
  reg signed  [  AYB_PROD_W-1:0] cmb_rr_s8;
  reg signed  [  AYB_PROD_W-1:0] cmb_ii_s8;
  reg signed  [  AYB_PROD_W-1:0] cmb_ri_s8;
  reg signed  [  AYB_PROD_W-1:0] cmb_ir_s8;

  always @(posedge clk) begin
    cmb_rr_s8 <= cmb_w_re * cmb_x_re;
    cmb_ii_s8 <= cmb_w_im * cmb_x_im;
    cmb_ri_s8 <= cmb_w_re * cmb_x_im;
    cmb_ir_s8 <= cmb_w_im * cmb_x_re;
  end

  // COMPLEX COMBINE
  always @(posedge clk) begin
    cmb_re_s9 <= {cmb_rr_s8[AYB_PROD_W-1], cmb_rr_s8} + {cmb_ii_s8[AYB_PROD_W-1], cmb_ii_s8};
    cmb_im_s9 <= {cmb_ri_s8[AYB_PROD_W-1], cmb_ri_s8} - {cmb_ir_s8[AYB_PROD_W-1], cmb_ir_s8};
  end

endmodule
