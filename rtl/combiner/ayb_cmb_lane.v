// Combiner datapath of one beam and lane: weight select, products, adder tree, scaling.
module ayb_cmb_lane #(
    parameter integer NUM_DOF = 64  // fewer only in layout trials
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  pst_tag_s6,
    input  wire [32*NUM_DOF-1:0] pst_win_s6,
    input  wire [32*NUM_DOF-1:0] wb_weights0,
    input  wire [32*NUM_DOF-1:0] wb_weights1,
    input  wire [          11:0] wb_scale0,
    input  wire [          11:0] wb_scale1,
    output wire                  cmb_tag_s17,
    output wire [          31:0] cmb_sample_s17,
    output wire                  cmb_sat_s17
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VEC_W = NUM_DOF * AYB_CPLX_W;
  localparam integer LEAF_W = AYB_PROD_W + 1;
  localparam integer LEAVES = 2 * AYB_NUM_DOF;  // real parts, then imaginary parts
  localparam integer DIFF_W = AYB_SHIFT_W + 2;
  localparam [DIFF_W-1:0] SHIFT_MAX = AYB_EFF_SHIFT_MAX[DIFF_W-1:0];
  localparam integer TAG_STAGES = 11;  // s7 to s17
  localparam integer SHIFT_STAGES = 9;  // s7 to s15

  // WEIGHT AND SHIFT SELECT
  wire [AYB_SHIFT_W+AYB_EXP_W-1:0] cmb_scale = pst_tag_s6 ? wb_scale1 : wb_scale0;
  wire [AYB_SHIFT_W-1:0] cmb_sh = cmb_scale[AYB_SHIFT_W+AYB_EXP_W-1:AYB_EXP_W];
  wire [AYB_EXP_W-1:0] cmb_exp = cmb_scale[AYB_EXP_W-1:0];
  wire [DIFF_W-1:0] cmb_diff = {2'b00, cmb_sh} - {{2{cmb_exp[AYB_EXP_W-1]}}, cmb_exp};
  wire [AYB_SHIFT_W-1:0] cmb_shift = cmb_diff[DIFF_W-1] ? {AYB_SHIFT_W{1'b0}} :
      (cmb_diff > SHIFT_MAX) ? SHIFT_MAX[AYB_SHIFT_W-1:0] :
      cmb_diff[AYB_SHIFT_W-1:0];

  reg [VEC_W-1:0] cmb_win_s7;
  reg [VEC_W-1:0] cmb_weights_s7;

  always @(posedge clk) begin
    cmb_win_s7     <= pst_win_s6;
    cmb_weights_s7 <= pst_tag_s6 ? wb_weights1 : wb_weights0;
  end

  // TAG AND SHIFT CARRIED WITH THE DATA
  // The shift is latched with the weights so that nothing reads the bank after
  // the products, as the bank may be rewritten once the sample has left s8.
  reg [TAG_STAGES-1:0] cmb_tag_line;  // s7 in bit 0
  reg [SHIFT_STAGES*AYB_SHIFT_W-1:0] cmb_shift_line;  // s7 in the low field

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmb_tag_line   <= {TAG_STAGES{1'b0}};
      cmb_shift_line <= {(SHIFT_STAGES * AYB_SHIFT_W) {1'b0}};
    end else begin
      cmb_tag_line   <= {cmb_tag_line[TAG_STAGES-2:0], pst_tag_s6};
      cmb_shift_line <= {cmb_shift_line[(SHIFT_STAGES-1)*AYB_SHIFT_W-1:0], cmb_shift};
    end
  end

  assign cmb_tag_s17 = cmb_tag_line[TAG_STAGES-1];

  // PRODUCTS AND COMPLEX COMBINE, conj(w) x
  wire [LEAVES*LEAF_W-1:0] cmb_leaf_s9;

  genvar i;
  generate
    for (i = 0; i < NUM_DOF; i = i + 1) begin : g_dof
      ayb_cmb_prod u_prod (
          .clk          (clk),
          .cmb_weight_s7(cmb_weights_s7[AYB_CPLX_W*i+:AYB_CPLX_W]),
          .cmb_sample_s7(cmb_win_s7[AYB_CPLX_W*i+:AYB_CPLX_W]),
          .cmb_re_s9    (cmb_leaf_s9[LEAF_W*i+:LEAF_W]),
          .cmb_im_s9    (cmb_leaf_s9[LEAF_W*(AYB_NUM_DOF+i)+:LEAF_W])
      );
    end

    // Leaves past NUM_DOF are zero, so the tree keeps its full-size depth.
    for (i = NUM_DOF; i < AYB_NUM_DOF; i = i + 1) begin : g_unused
      assign cmb_leaf_s9[LEAF_W*i+:LEAF_W] = {LEAF_W{1'b0}};
      assign cmb_leaf_s9[LEAF_W*(AYB_NUM_DOF+i)+:LEAF_W] = {LEAF_W{1'b0}};
    end
  endgenerate

  // ADDER TREE
  wire [ (LEAVES/2)*(LEAF_W+1)-1:0] cmb_sum_s10;
  wire [ (LEAVES/4)*(LEAF_W+2)-1:0] cmb_sum_s11;
  wire [ (LEAVES/8)*(LEAF_W+3)-1:0] cmb_sum_s12;
  wire [(LEAVES/16)*(LEAF_W+4)-1:0] cmb_sum_s13;
  wire [(LEAVES/32)*(LEAF_W+5)-1:0] cmb_sum_s14;
  wire [(LEAVES/64)*(LEAF_W+6)-1:0] cmb_sum_s15;

  ayb_cmb_add_level #(
      .COUNT(LEAVES),
      .IN_W (LEAF_W)
  ) u_level_s10 (
      .clk        (clk),
      .cmb_sum_in (cmb_leaf_s9),
      .cmb_sum_out(cmb_sum_s10)
  );

  ayb_cmb_add_level #(
      .COUNT(LEAVES / 2),
      .IN_W (LEAF_W + 1)
  ) u_level_s11 (
      .clk        (clk),
      .cmb_sum_in (cmb_sum_s10),
      .cmb_sum_out(cmb_sum_s11)
  );

  ayb_cmb_add_level #(
      .COUNT(LEAVES / 4),
      .IN_W (LEAF_W + 2)
  ) u_level_s12 (
      .clk        (clk),
      .cmb_sum_in (cmb_sum_s11),
      .cmb_sum_out(cmb_sum_s12)
  );

  ayb_cmb_add_level #(
      .COUNT(LEAVES / 8),
      .IN_W (LEAF_W + 3)
  ) u_level_s13 (
      .clk        (clk),
      .cmb_sum_in (cmb_sum_s12),
      .cmb_sum_out(cmb_sum_s13)
  );

  ayb_cmb_add_level #(
      .COUNT(LEAVES / 16),
      .IN_W (LEAF_W + 4)
  ) u_level_s14 (
      .clk        (clk),
      .cmb_sum_in (cmb_sum_s13),
      .cmb_sum_out(cmb_sum_s14)
  );

  ayb_cmb_add_level #(
      .COUNT(LEAVES / 32),
      .IN_W (LEAF_W + 5)
  ) u_level_s15 (
      .clk        (clk),
      .cmb_sum_in (cmb_sum_s14),
      .cmb_sum_out(cmb_sum_s15)
  );

  // SHIFT, ROUND AND SATURATE
  localparam integer ROOT_W = LEAF_W + 6;
  wire [ROOT_W-1:0] cmb_re_s15 = cmb_sum_s15[ROOT_W-1:0];
  wire [ROOT_W-1:0] cmb_im_s15 = cmb_sum_s15[2*ROOT_W-1:ROOT_W];
  wire [AYB_SHIFT_W-1:0] cmb_shift_s15 = cmb_shift_line[SHIFT_STAGES*AYB_SHIFT_W-1-:AYB_SHIFT_W];
  wire [AYB_SAMPLE_W-1:0] cmb_re_s17;
  wire [AYB_SAMPLE_W-1:0] cmb_im_s17;
  wire cmb_re_sat_s17;
  wire cmb_im_sat_s17;

  ayb_cmb_round u_round_re (
      .clk           (clk),
      .cmb_acc_s15   ({{(AYB_TREE_W - ROOT_W) {cmb_re_s15[ROOT_W-1]}}, cmb_re_s15}),
      .cmb_shift_s15 (cmb_shift_s15),
      .cmb_sample_s17(cmb_re_s17),
      .cmb_sat_s17   (cmb_re_sat_s17)
  );

  ayb_cmb_round u_round_im (
      .clk           (clk),
      .cmb_acc_s15   ({{(AYB_TREE_W - ROOT_W) {cmb_im_s15[ROOT_W-1]}}, cmb_im_s15}),
      .cmb_shift_s15 (cmb_shift_s15),
      .cmb_sample_s17(cmb_im_s17),
      .cmb_sat_s17   (cmb_im_sat_s17)
  );

  assign cmb_sample_s17 = {cmb_im_s17, cmb_re_s17};
  assign cmb_sat_s17 = cmb_re_sat_s17 | cmb_im_sat_s17;

endmodule
