// One Newton step toward 1/sqrt(m), y * (1.5 - (m/2) * y * y).
module ayb_fp_rsqrt_step (
    input  wire        clk,
    input  wire [31:0] y,
    input  wire [31:0] half,  // m / 2
    output wire [31:0] next
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = AYB_FP_W;
  localparam integer FRAC_W = AYB_FP_FRAC_W;
  localparam [W-1:0] THREE_HALVES = {1'b0, AYB_FP_ONE[W-2:FRAC_W], 1'b1, {(FRAC_W - 1) {1'b0}}};

  // SQUARE
  wire [W-1:0] step_square;

  ayb_fp_mul u_mul_square (
      .clk(clk),
      .a  (y),
      .b  (y),
      .p  (step_square)
  );

  // TIMES HALF OPERAND
  wire [W-1:0] step_half_mul;
  wire [W-1:0] step_scaled;

  ayb_fp_delay #(
      .WIDTH(W),
      .DEPTH(AYB_FP_MUL_LAT)
  ) u_half_delay (
      .clk (clk),
      .din (half),
      .dout(step_half_mul)
  );

  ayb_fp_mul u_mul_half (
      .clk(clk),
      .a  (step_half_mul),
      .b  (step_square),
      .p  (step_scaled)
  );

  // CORRECTION
  wire [W-1:0] step_correction;

  ayb_fp_add u_add_correction (
      .clk(clk),
      .a  (THREE_HALVES),
      .b  (step_scaled),
      .sub(1'b1),
      .s  (step_correction)
  );

  // UPDATE
  wire [W-1:0] step_y_late;

  ayb_fp_delay #(
      .WIDTH(W),
      .DEPTH(2 * AYB_FP_MUL_LAT + AYB_FP_ADD_LAT)
  ) u_y_delay (
      .clk (clk),
      .din (y),
      .dout(step_y_late)
  );

  ayb_fp_mul u_mul_update (
      .clk(clk),
      .a  (step_y_late),
      .b  (step_correction),
      .p  (next)
  );

endmodule
