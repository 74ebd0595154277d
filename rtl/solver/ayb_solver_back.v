// Back substitution control: one weight pair per step, broadcast to the lanes, and the largest weight exponent.
module ayb_solver_back (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          back_flush,
    input  wire          back_start,
    output wire          back_done,
    input  wire [2047:0] buf_d,
    input  wire [4095:0] buf_t0,
    input  wire [4095:0] buf_t1,
    // LANES
    output reg           seq_back_start,
    output reg  [   5:0] seq_back_row,
    output reg  [ 127:0] back_w,
    // WEIGHT STORE
    output reg           back_t_we,
    output reg           back_t_beam,
    output reg  [   5:0] back_t_idx,
    output reg  [  63:0] back_t_data,
    // RESULTS
    output reg  [  13:0] back_exp_max,    // beam b at 7 b, 0 when every part is zero
    output reg  [   1:0] back_nf
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  // Step length: the lanes issue at most 16 operations from cycle 8 of a step, and
  // the next step reads its T values 12 cycles after the last of them.
  localparam [4:0] STEP_LAST = 5'd31;  // 32 clocks per step
  localparam integer MUL_LAT = AYB_FP_MUL_LAT;
  localparam [4:0] AT_MUL = 5'd1;
  localparam [4:0] AT_WRITE0 = AT_MUL + MUL_LAT[4:0] + 5'd1;
  localparam [4:0] AT_WRITE1 = AT_WRITE0 + 5'd1;
  localparam [4:0] AT_LANES = AT_WRITE1 + 5'd1;
  localparam [6:0] EXP_NF = AYB_FP_EXP_NF[6:0];

  reg       back_active;
  reg [5:0] back_row;
  reg [4:0] back_cycle;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_active <= 1'b0;
      back_row <= 6'd0;
      back_cycle <= 5'd0;
    end else if (back_flush) begin
      back_active <= 1'b0;
    end else if (back_start) begin
      back_active <= 1'b1;
      back_row <= 6'd63;
      back_cycle <= 5'd0;
    end else if (back_active) begin
      back_cycle <= back_cycle + 5'd1;
      if (back_cycle == STEP_LAST) begin
        back_row <= back_row - 6'd1;
        if (back_row == 6'd0) begin
          back_active <= 1'b0;
        end
      end
    end
  end

  assign back_done = !back_active && !back_start;

  // WEIGHT PAIR
  // w = Q[i] T[i] for both beams, four real products.
  reg  [31:0] mul_q;
  reg  [63:0] mul_t0;
  reg  [63:0] mul_t1;
  wire [31:0] w0_re;
  wire [31:0] w0_im;
  wire [31:0] w1_re;
  wire [31:0] w1_im;

  always @(posedge clk) begin
    mul_q  <= buf_d[32*back_row+:32];
    mul_t0 <= buf_t0[64*back_row+:64];
    mul_t1 <= buf_t1[64*back_row+:64];
  end

  ayb_fp_mul u_mul0_re (
      .clk(clk),
      .a  (mul_q),
      .b  (mul_t0[31:0]),
      .p  (w0_re)
  );

  ayb_fp_mul u_mul0_im (
      .clk(clk),
      .a  (mul_q),
      .b  (mul_t0[63:32]),
      .p  (w0_im)
  );

  ayb_fp_mul u_mul1_re (
      .clk(clk),
      .a  (mul_q),
      .b  (mul_t1[31:0]),
      .p  (w1_re)
  );

  ayb_fp_mul u_mul1_im (
      .clk(clk),
      .a  (mul_q),
      .b  (mul_t1[63:32]),
      .p  (w1_im)
  );

  // BROADCAST AND WRITE-BACK
  wire capture = back_active && (back_cycle == AT_WRITE0 - 5'd1);

  always @(posedge clk) begin
    if (capture) begin
      back_w <= {w1_im, w1_re, w0_im, w0_re};
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_t_we <= 1'b0;
      back_t_beam <= 1'b0;
      back_t_idx <= 6'd0;
      back_t_data <= 64'd0;
      seq_back_start <= 1'b0;
      seq_back_row <= 6'd0;
    end else begin
      back_t_we <= 1'b0;
      seq_back_start <= 1'b0;
      if (back_active && !back_flush) begin
        if (back_cycle == AT_WRITE0) begin
          back_t_we   <= 1'b1;
          back_t_beam <= 1'b0;
          back_t_idx  <= back_row;
          back_t_data <= back_w[63:0];
        end
        if (back_cycle == AT_WRITE1) begin
          back_t_we   <= 1'b1;
          back_t_beam <= 1'b1;
          back_t_idx  <= back_row;
          back_t_data <= back_w[127:64];
        end
        if (back_cycle == AT_LANES && back_row != 6'd0) begin
          seq_back_start <= 1'b1;
          seq_back_row   <= back_row;
        end
      end
    end
  end

  // EXPONENT AND CHECKS
  function [6:0] larger;
    input [6:0] current;
    input [6:0] field;
    begin
      larger = (field > current) ? field : current;
    end
  endfunction

  wire [6:0] exp_current = back_t_beam ? back_exp_max[13:7] : back_exp_max[6:0];
  wire [6:0] exp_next = larger(larger(exp_current, back_t_data[30:24]), back_t_data[62:56]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      back_exp_max <= 14'd0;
      back_nf <= 2'b00;
    end else if (back_start) begin
      back_exp_max <= 14'd0;
      back_nf <= 2'b00;
    end else if (back_t_we) begin
      if (back_t_beam) begin
        back_exp_max[13:7] <= exp_next;
      end else begin
        back_exp_max[6:0] <= exp_next;
      end
      if ((back_t_data[30:24] == EXP_NF) || (back_t_data[62:56] == EXP_NF)) begin
        back_nf[back_t_beam] <= 1'b1;
      end
    end
  end

endmodule
