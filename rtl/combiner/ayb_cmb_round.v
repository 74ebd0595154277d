// Combiner output scaling: right shift by S, round half to even, saturate to 16 bits.
module ayb_cmb_round (
    input  wire        clk,
    input  wire [39:0] cmb_acc_s15,
    input  wire [ 5:0] cmb_shift_s15,
    output reg  [15:0] cmb_sample_s17,
    output reg         cmb_sat_s17
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  // The shift reaches 47, so the accumulator is sign-extended to 48 bits to
  // give the round and sticky bits of a shift past its own width.
  localparam integer EXT_W = AYB_EFF_SHIFT_MAX + 1;
  localparam [AYB_SAMPLE_W-1:0] SAT_POS = {1'b0, {(AYB_SAMPLE_W - 1) {1'b1}}};
  localparam [AYB_SAMPLE_W-1:0] SAT_NEG = {1'b1, {(AYB_SAMPLE_W - 1) {1'b0}}};

  // SHIFT, ROUND AND STICKY BITS
  wire signed [EXT_W-1:0] cmb_acc_ext = {
    {(EXT_W - AYB_TREE_W) {cmb_acc_s15[AYB_TREE_W-1]}}, cmb_acc_s15
  };
  // Waiver: the floor fits in 40 bits, so the sign copies above it are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [EXT_W:0] cmb_guarded = $signed({cmb_acc_ext, 1'b0}) >>> cmb_shift_s15;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AYB_TREE_W-1:0] cmb_floor = cmb_guarded[AYB_TREE_W:1];
  wire cmb_half = cmb_guarded[0];

  wire [EXT_W-1:0] cmb_sticky_mask;

  genvar j;
  generate
    for (j = 0; j < EXT_W; j = j + 1) begin : g_mask
      assign cmb_sticky_mask[j] = ({1'b0, cmb_shift_s15} > j + 1);
    end
  endgenerate

  wire cmb_sticky = |(cmb_acc_ext & cmb_sticky_mask);

  reg [AYB_TREE_W-1:0] cmb_floor_s16;
  reg cmb_inc_s16;

  always @(posedge clk) begin
    cmb_floor_s16 <= cmb_floor;
    cmb_inc_s16   <= cmb_half & (cmb_sticky | cmb_floor[0]);
  end

  // INCREMENT AND SATURATE
  // The increment is added to the low 16 bits of the floor only. The range
  // check therefore looks at the floor and the increment together: 32767 plus
  // one overflows, and -32769 plus one comes back into range.
  wire cmb_top_ones = &cmb_floor_s16[AYB_TREE_W-2:AYB_SAMPLE_W];
  wire cmb_low_ones = &cmb_floor_s16[AYB_SAMPLE_W-2:0];
  wire cmb_pos = ~cmb_floor_s16[AYB_TREE_W-1] &
      ((|cmb_floor_s16[AYB_TREE_W-2:AYB_SAMPLE_W-1]) | (cmb_low_ones & cmb_inc_s16));
  wire cmb_neg = cmb_floor_s16[AYB_TREE_W-1] & ~(cmb_top_ones & cmb_floor_s16[AYB_SAMPLE_W-1]) &
      ~(cmb_top_ones & cmb_low_ones & cmb_inc_s16);
  wire [AYB_SAMPLE_W-1:0] cmb_round = cmb_floor_s16[AYB_SAMPLE_W-1:0] +
      {{(AYB_SAMPLE_W - 1) {1'b0}}, cmb_inc_s16};

  always @(posedge clk) begin
    cmb_sample_s17 <= cmb_pos ? SAT_POS : cmb_neg ? SAT_NEG : cmb_round;
    cmb_sat_s17    <= cmb_pos | cmb_neg;
  end

endmodule
