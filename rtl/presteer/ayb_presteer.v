// Pre-steering: per element tapped line and 4-tap windows at each beam's TTD.
module ayb_presteer #(
    parameter integer NUM_ELEM = 16  // fewer only in layout trials
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire                    ing_valid_s5,
    input  wire [ 64*NUM_ELEM-1:0] ing_data_s5,
    input  wire [             3:0] wb_tag_s5,
    input  wire [             1:0] wb_bvalid_s5,
    input  wire [ 16*NUM_ELEM-1:0] wb_ttd,
    output reg                     pst_valid_s6,
    output reg  [             1:0] pst_bvalid_s6,
    output reg  [             3:0] pst_tag_s6,
    output wire [512*NUM_ELEM-1:0] pst_win_s6,
    output wire [128*NUM_ELEM-1:0] pst_cov_win_s6
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HIST_LEN = AYB_PST_DEPTH - AYB_NUM_LANE;  // samples kept past the beat
  localparam integer HIST_W = HIST_LEN * AYB_CPLX_W;
  localparam integer TAPS_W = AYB_PST_DEPTH * AYB_CPLX_W;
  localparam integer WIN_W = AYB_NUM_TAP * AYB_CPLX_W;  // one element's window
  localparam integer BANK_TTD_W = NUM_ELEM * AYB_TTD_W;
  localparam integer BEAM_WIN_W = NUM_ELEM * WIN_W;
  localparam integer TAP_IDX_W = AYB_TTD_W + 1;

  // CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pst_valid_s6  <= 1'b0;
      pst_bvalid_s6 <= 2'b00;
      pst_tag_s6    <= 4'b0000;
    end else begin
      pst_valid_s6  <= ing_valid_s5;
      pst_bvalid_s6 <= wb_bvalid_s5;
      pst_tag_s6    <= wb_tag_s5;
    end
  end

  // PER ELEMENT
  // Tap a of an element is sample p + 1 - a, with p the lane 0 position of the
  // beat in s5. Taps 0 and 1 are that beat, so only 18 samples are stored.
  genvar e;
  genvar b;
  genvar l;
  generate
    for (e = 0; e < NUM_ELEM; e = e + 1) begin : g_elem
      reg  [HIST_W-1:0] pst_line;
      wire [TAPS_W-1:0] pst_taps;

      assign pst_taps = {
        pst_line,
        ing_data_s5[AYB_BEAT_W*e+:AYB_CPLX_W],
        ing_data_s5[AYB_BEAT_W*e+AYB_CPLX_W+:AYB_CPLX_W]
      };

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pst_line <= {HIST_W{1'b0}};
        end else if (ing_valid_s5) begin
          pst_line <= pst_taps[HIST_W-1:0];
        end
      end

      // Unsteered lane 0 window
      reg [WIN_W-1:0] pst_cov_s6;

      always @(posedge clk) begin
        pst_cov_s6 <= pst_taps[AYB_CPLX_W+:WIN_W];
      end

      assign pst_cov_win_s6[WIN_W*e+:WIN_W] = pst_cov_s6;

      // Steered windows, v[4e + k] = x[p + l - T - k] at tap T + k + 1 - l
      for (b = 0; b < AYB_NUM_BEAM; b = b + 1) begin : g_beam
        for (l = 0; l < AYB_NUM_LANE; l = l + 1) begin : g_lane
          wire                 pst_bank = wb_tag_s5[AYB_NUM_LANE*b+l];
          wire [AYB_TTD_W-1:0] pst_ttd0 = wb_ttd[BANK_TTD_W*(2*b)+AYB_TTD_W*e+:AYB_TTD_W];
          wire [AYB_TTD_W-1:0] pst_ttd1 = wb_ttd[BANK_TTD_W*(2*b+1)+AYB_TTD_W*e+:AYB_TTD_W];
          wire [AYB_TTD_W-1:0] pst_ttd = pst_bank ? pst_ttd1 : pst_ttd0;
          localparam [TAP_IDX_W-1:0] LANE_SKEW = 1 - l;
          wire [TAP_IDX_W-1:0] pst_first = {1'b0, pst_ttd} + LANE_SKEW;
          reg  [    WIN_W-1:0] pst_win;

          always @(posedge clk) begin
            pst_win <= pst_taps[AYB_CPLX_W*pst_first+:WIN_W];
          end

          assign pst_win_s6[BEAM_WIN_W*(AYB_NUM_LANE*b+l)+WIN_W*e+:WIN_W] = pst_win;
        end
      end
    end
  endgenerate

endmodule
