// Element ingest: input register, per element calibration and alignment delay.
module ayb_ingest #(
    parameter integer NUM_ELEM = 16  // fewer only in layout trials
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire [   NUM_ELEM-1:0] elem_valid,
    input  wire [64*NUM_ELEM-1:0] elem_data,
    input  wire [32*NUM_ELEM-1:0] reg_cal,
    input  wire [ 6*NUM_ELEM-1:0] reg_align,
    output reg                    ing_beat_valid_s1,
    output reg                    ing_mismatch_s1,
    output wire [   NUM_ELEM-1:0] ing_sat_evt,
    output reg                    ing_valid_s5,
    output wire [64*NUM_ELEM-1:0] ing_data_s5
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer DATA_W = NUM_ELEM * AYB_BEAT_W;
  localparam integer ALIGN_ALL_W = NUM_ELEM * AYB_ALIGN_W;

  // INPUT REGISTER
  reg [DATA_W-1:0] ing_data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_beat_valid_s1 <= 1'b0;
      ing_mismatch_s1   <= 1'b0;
    end else begin
      ing_beat_valid_s1 <= &elem_valid;
      ing_mismatch_s1   <= (|elem_valid) & ~(&elem_valid);
    end
  end

  always @(posedge clk) begin
    ing_data_s1 <= elem_data;
  end

  // VALID AND ALIGNMENT CARRIED WITH THE DATA
  // The register file updates reg_cal and reg_align in the cycle after the
  // write, which is when the write cycle's beat sits in s1, so both are
  // sampled here and not later.
  reg                   ing_valid_s2;
  reg                   ing_valid_s3;
  reg                   ing_valid_s4;
  reg [ALIGN_ALL_W-1:0] ing_align_s2;
  reg [ALIGN_ALL_W-1:0] ing_align_s3;
  reg [ALIGN_ALL_W-1:0] ing_align_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_valid_s2 <= 1'b0;
      ing_valid_s3 <= 1'b0;
      ing_valid_s4 <= 1'b0;
      ing_valid_s5 <= 1'b0;
    end else begin
      ing_valid_s2 <= ing_beat_valid_s1;
      ing_valid_s3 <= ing_valid_s2;
      ing_valid_s4 <= ing_valid_s3;
      ing_valid_s5 <= ing_valid_s4;
    end
  end

  always @(posedge clk) begin
    ing_align_s2 <= reg_align;
    ing_align_s3 <= ing_align_s2;
    ing_align_s4 <= ing_align_s3;
  end

  // PER ELEMENT
  genvar e;
  genvar l;
  generate
    for (e = 0; e < NUM_ELEM; e = e + 1) begin : g_elem
      wire [  AYB_BEAT_W-1:0] ing_beat_s4;
      wire [AYB_NUM_LANE-1:0] ing_sat_s4;

      for (l = 0; l < AYB_NUM_LANE; l = l + 1) begin : g_lane
        ayb_ingest_cal u_cal (
            .clk          (clk),
            .ing_sample_s1(ing_data_s1[AYB_BEAT_W*e+AYB_CPLX_W*l+:AYB_CPLX_W]),
            .reg_cal      (reg_cal[AYB_CPLX_W*e+:AYB_CPLX_W]),
            .ing_sample_s4(ing_beat_s4[AYB_CPLX_W*l+:AYB_CPLX_W]),
            .ing_sat_s4   (ing_sat_s4[l])
        );
      end

      assign ing_sat_evt[e] = ing_valid_s4 & (|ing_sat_s4);

      ayb_ingest_align u_align (
          .clk         (clk),
          .rst_n       (rst_n),
          .ing_valid_s4(ing_valid_s4),
          .ing_align_s4(ing_align_s4[AYB_ALIGN_W*e+:AYB_ALIGN_W]),
          .ing_beat_s4 (ing_beat_s4),
          .ing_beat_s5 (ing_data_s5[AYB_BEAT_W*e+:AYB_BEAT_W])
      );
    end
  endgenerate

endmodule
