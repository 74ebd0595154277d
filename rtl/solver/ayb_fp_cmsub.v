// Complex multiply-subtract, acc - x*y or acc - x*conj(y), rounded after every step.
module ayb_fp_cmsub (
    input  wire        clk,
    input  wire [63:0] acc,
    input  wire [63:0] x,
    input  wire [63:0] y,
    input  wire        conj_y,
    output wire [63:0] r
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer W = AYB_FP_W;
  localparam integer SUM_AT = AYB_FP_MUL_LAT + AYB_FP_ADD_LAT;  // acc waits for the sums

  wire [W-1:0] cms_x_re = x[W-1:0];
  wire [W-1:0] cms_x_im = x[2*W-1:W];
  wire [W-1:0] cms_y_re = y[W-1:0];
  wire [W-1:0] cms_y_im = y[2*W-1:W];

  // PRODUCTS
  wire [W-1:0] cms_rr;
  wire [W-1:0] cms_ii;
  wire [W-1:0] cms_ir;
  wire [W-1:0] cms_ri;

  ayb_fp_mul u_mul_rr (
      .clk(clk),
      .a  (cms_x_re),
      .b  (cms_y_re),
      .p  (cms_rr)
  );

  ayb_fp_mul u_mul_ii (
      .clk(clk),
      .a  (cms_x_im),
      .b  (cms_y_im),
      .p  (cms_ii)
  );

  ayb_fp_mul u_mul_ir (
      .clk(clk),
      .a  (cms_x_im),
      .b  (cms_y_re),
      .p  (cms_ir)
  );

  ayb_fp_mul u_mul_ri (
      .clk(clk),
      .a  (cms_x_re),
      .b  (cms_y_im),
      .p  (cms_ri)
  );

  // PRODUCT SUMS
  wire cms_conj_mul;

  ayb_fp_delay #(
      .WIDTH(1),
      .DEPTH(AYB_FP_MUL_LAT)
  ) u_conj_delay (
      .clk (clk),
      .din (conj_y),
      .dout(cms_conj_mul)
  );

  wire [W-1:0] cms_sum_re;
  wire [W-1:0] cms_sum_im;

  ayb_fp_add u_add_re (
      .clk(clk),
      .a  (cms_rr),
      .b  (cms_ii),
      .sub(~cms_conj_mul),
      .s  (cms_sum_re)
  );

  ayb_fp_add u_add_im (
      .clk(clk),
      .a  (cms_ir),
      .b  (cms_ri),
      .sub(cms_conj_mul),
      .s  (cms_sum_im)
  );

  // SUBTRACT FROM ACC
  wire [2*W-1:0] cms_acc_sum;

  ayb_fp_delay #(
      .WIDTH(2 * W),
      .DEPTH(SUM_AT)
  ) u_acc_delay (
      .clk (clk),
      .din (acc),
      .dout(cms_acc_sum)
  );

  ayb_fp_add u_sub_re (
      .clk(clk),
      .a  (cms_acc_sum[W-1:0]),
      .b  (cms_sum_re),
      .sub(1'b1),
      .s  (r[W-1:0])
  );

  ayb_fp_add u_sub_im (
      .clk(clk),
      .a  (cms_acc_sum[2*W-1:W]),
      .b  (cms_sum_im),
      .sub(1'b1),
      .s  (r[2*W-1:W])
  );

endmodule
