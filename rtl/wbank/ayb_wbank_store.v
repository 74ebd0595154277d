// One weight bank in flops: 64 weights, scale and TTD with masked writes.
module ayb_wbank_store #(
    parameter integer NUM_DOF = 64  // fewer only in layout trials
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  wb_weight_we,
    input  wire [           5:0] wb_weight_addr,
    input  wire [          31:0] wb_weight_data,
    input  wire [          31:0] wb_weight_mask,
    input  wire                  wb_scale_we,
    input  wire [          11:0] wb_scale_data,
    input  wire [          11:0] wb_scale_mask,
    input  wire                  wb_ttd_we,
    input  wire [          63:0] wb_ttd_data,
    input  wire [          63:0] wb_ttd_mask,
    output wire [32*NUM_DOF-1:0] wb_weights,
    output reg  [          11:0] wb_scale,
    output reg  [          63:0] wb_ttd
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SCALE_W = AYB_SHIFT_W + AYB_EXP_W;
  localparam integer BANK_TTD_W = AYB_NUM_ELEM * AYB_TTD_W;

  // WEIGHTS
  genvar i;
  generate
    for (i = 0; i < NUM_DOF; i = i + 1) begin : g_word
      reg [AYB_CPLX_W-1:0] wb_word;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_word <= {AYB_CPLX_W{1'b0}};
        end else if (wb_weight_we && wb_weight_addr == i) begin
          wb_word <= (wb_word & ~wb_weight_mask) | (wb_weight_data & wb_weight_mask);
        end
      end

      assign wb_weights[AYB_CPLX_W*i+:AYB_CPLX_W] = wb_word;
    end
  endgenerate

  // SCALE AND TTD
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_scale <= {SCALE_W{1'b0}};
    end else if (wb_scale_we) begin
      wb_scale <= (wb_scale & ~wb_scale_mask) | (wb_scale_data & wb_scale_mask);
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_ttd <= {BANK_TTD_W{1'b0}};
    end else if (wb_ttd_we) begin
      wb_ttd <= (wb_ttd & ~wb_ttd_mask) | (wb_ttd_data & wb_ttd_mask);
    end
  end

endmodule
