// Space-time combiner of both beams and the AXI4-Stream output registers.
module ayb_combiner #(
    parameter integer NUM_DOF = 64  // fewer only in layout trials
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [            1:0] pst_bvalid_s6,
    input  wire [            3:0] pst_tag_s6,
    input  wire [128*NUM_DOF-1:0] pst_win_s6,
    input  wire [128*NUM_DOF-1:0] wb_weights,
    input  wire [           47:0] wb_scale,
    output wire                   beam0_tvalid,
    output wire [           63:0] beam0_tdata,
    output wire [            3:0] beam0_tuser,
    output wire                   beam1_tvalid,
    output wire [           63:0] beam1_tdata,
    output wire [            3:0] beam1_tuser,
    output reg  [            1:0] cmb_overflow_evt
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer VEC_W = NUM_DOF * AYB_CPLX_W;
  localparam integer SCALE_W = AYB_SHIFT_W + AYB_EXP_W;
  localparam integer USER_W = 2 * AYB_NUM_LANE;
  localparam integer VALID_STAGES = 11;  // s7 to s17

  // BEAM VALID
  reg [AYB_NUM_BEAM*VALID_STAGES-1:0] cmb_bvalid_line;  // s7 in the low pair

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmb_bvalid_line <= {(AYB_NUM_BEAM * VALID_STAGES) {1'b0}};
    end else begin
      cmb_bvalid_line <= {cmb_bvalid_line[AYB_NUM_BEAM*(VALID_STAGES-1)-1:0], pst_bvalid_s6};
    end
  end

  wire [AYB_NUM_BEAM-1:0] cmb_bvalid_s17 = cmb_bvalid_line[AYB_NUM_BEAM*VALID_STAGES-1-:AYB_NUM_BEAM];

  // BEAM AND LANE DATAPATHS
  reg [1:0] cmb_tvalid_s18;
  reg [AYB_BEAT_W*AYB_NUM_BEAM-1:0] cmb_tdata_s18;
  reg [USER_W*AYB_NUM_BEAM-1:0] cmb_tuser_s18;

  genvar b;
  genvar l;
  generate
    for (b = 0; b < AYB_NUM_BEAM; b = b + 1) begin : g_beam
      wire [AYB_NUM_LANE-1:0] cmb_tag_s17;
      wire [AYB_NUM_LANE-1:0] cmb_sat_s17;
      wire [  AYB_BEAT_W-1:0] cmb_beat_s17;

      for (l = 0; l < AYB_NUM_LANE; l = l + 1) begin : g_lane
        ayb_cmb_lane #(
            .NUM_DOF(NUM_DOF)
        ) u_lane (
            .clk           (clk),
            .rst_n         (rst_n),
            .pst_tag_s6    (pst_tag_s6[AYB_NUM_LANE*b+l]),
            .pst_win_s6    (pst_win_s6[VEC_W*(AYB_NUM_LANE*b+l)+:VEC_W]),
            .wb_weights0   (wb_weights[VEC_W*(2*b)+:VEC_W]),
            .wb_weights1   (wb_weights[VEC_W*(2*b+1)+:VEC_W]),
            .wb_scale0     (wb_scale[SCALE_W*(2*b)+:SCALE_W]),
            .wb_scale1     (wb_scale[SCALE_W*(2*b+1)+:SCALE_W]),
            .cmb_tag_s17   (cmb_tag_s17[l]),
            .cmb_sample_s17(cmb_beat_s17[AYB_CPLX_W*l+:AYB_CPLX_W]),
            .cmb_sat_s17   (cmb_sat_s17[l])
        );
      end

      // OUTPUT REGISTER
      // Data and user bits are forced to zero while TVALID is low.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmb_tvalid_s18[b] <= 1'b0;
          cmb_tdata_s18[AYB_BEAT_W*b+:AYB_BEAT_W] <= {AYB_BEAT_W{1'b0}};
          cmb_tuser_s18[USER_W*b+:USER_W] <= {USER_W{1'b0}};
          cmb_overflow_evt[b] <= 1'b0;
        end else begin
          cmb_tvalid_s18[b] <= cmb_bvalid_s17[b];
          cmb_tdata_s18[AYB_BEAT_W*b+:AYB_BEAT_W] <= cmb_bvalid_s17[b] ? cmb_beat_s17 :
              {AYB_BEAT_W{1'b0}};
          cmb_tuser_s18[USER_W*b+:USER_W] <= cmb_bvalid_s17[b] ?
              {cmb_tag_s17[1], cmb_sat_s17[1], cmb_tag_s17[0], cmb_sat_s17[0]} : {USER_W{1'b0}};
          cmb_overflow_evt[b] <= cmb_bvalid_s17[b] & (|cmb_sat_s17);
        end
      end
    end
  endgenerate

  assign beam0_tvalid = cmb_tvalid_s18[0];
  assign beam0_tdata  = cmb_tdata_s18[AYB_BEAT_W-1:0];
  assign beam0_tuser  = cmb_tuser_s18[USER_W-1:0];
  assign beam1_tvalid = cmb_tvalid_s18[1];
  assign beam1_tdata  = cmb_tdata_s18[2*AYB_BEAT_W-1:AYB_BEAT_W];
  assign beam1_tuser  = cmb_tuser_s18[2*USER_W-1:USER_W];

endmodule
