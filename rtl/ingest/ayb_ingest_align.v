// Alignment delay of one element: circular buffer of 32 beats in flops.
module ayb_ingest_align (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ing_valid_s4,
    input  wire [ 5:0] ing_align_s4,
    input  wire [63:0] ing_beat_s4,
    output reg  [63:0] ing_beat_s5
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PTR_W = AYB_ALIGN_W - 1;
  localparam integer DEPTH = 1 << PTR_W;  // beats, 64 samples

  // BUFFER
  reg [           PTR_W-1:0] ing_wr_ptr;
  reg [DEPTH*AYB_BEAT_W-1:0] ing_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ing_wr_ptr <= {PTR_W{1'b0}};
    end else if (ing_valid_s4) begin
      ing_wr_ptr <= ing_wr_ptr + 1'b1;
    end
  end

  genvar w;
  generate
    for (w = 0; w < DEPTH; w = w + 1) begin : g_word
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          ing_line[AYB_BEAT_W*w+:AYB_BEAT_W] <= {AYB_BEAT_W{1'b0}};
        end else if (ing_valid_s4 && ing_wr_ptr == w) begin
          ing_line[AYB_BEAT_W*w+:AYB_BEAT_W] <= ing_beat_s4;
        end
      end
    end
  endgenerate

  // READ WITH RE-PAIRING
  // Lane 0 sits ceil(A/2) beats back and lane 1 floor(A/2). An odd delay takes
  // lane 1 of the older beat for lane 0 and lane 0 of the newer one for lane 1.
  // The word at the write pointer is the oldest, 32 beats back.
  wire ing_odd = ing_align_s4[0];
  wire [PTR_W:0] ing_back0 = {1'b0, ing_align_s4[AYB_ALIGN_W-1:1]} + {{PTR_W{1'b0}}, ing_odd};
  wire [PTR_W-1:0] ing_back1 = ing_align_s4[AYB_ALIGN_W-1:1];
  wire [PTR_W-1:0] ing_addr0 = ing_wr_ptr - ing_back0[PTR_W-1:0];
  wire [PTR_W-1:0] ing_addr1 = ing_wr_ptr - ing_back1;

  wire [AYB_BEAT_W-1:0] ing_word0 = (ing_back0 == {(PTR_W + 1) {1'b0}}) ? ing_beat_s4 :
      ing_line[AYB_BEAT_W*ing_addr0+:AYB_BEAT_W];
  wire [AYB_BEAT_W-1:0] ing_word1 = (ing_back1 == {PTR_W{1'b0}}) ? ing_beat_s4 :
      ing_line[AYB_BEAT_W*ing_addr1+:AYB_BEAT_W];

  always @(posedge clk) begin
    ing_beat_s5[AYB_CPLX_W-1:0] <= ing_odd ? ing_word0[AYB_BEAT_W-1:AYB_CPLX_W] :
        ing_word0[AYB_CPLX_W-1:0];
    ing_beat_s5[AYB_BEAT_W-1:AYB_CPLX_W] <= ing_odd ? ing_word1[AYB_CPLX_W-1:0] :
        ing_word1[AYB_BEAT_W-1:AYB_CPLX_W];
  end

endmodule
