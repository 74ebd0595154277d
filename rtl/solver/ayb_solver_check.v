// Exact test of each beam's 16-bit weights against its committed constraints and responses.
module ayb_solver_check (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         check_flush,
    input  wire         check_clear,
    input  wire         check_valid,  // one term C[i][k] and W[i]
    input  wire         check_beam,
    input  wire [  1:0] check_col,
    input  wire [  5:0] check_row,
    input  wire [ 31:0] check_c,      // {C_im, C_re}, Q1.15
    input  wire [ 31:0] check_w,      // {W_im, W_re}
    input  wire [  5:0] cfg_k,
    input  wire [255:0] cfg_f,
    input  wire [ 11:0] check_exp,    // E of both beams
    output reg  [  1:0] check_fault
);

  localparam integer HALF_W = 16;
  localparam integer PROD_W = 32;
  localparam integer TERM_W = 33;  // one term of P
  localparam integer ACC_W = 39;  // P over 64 terms
  localparam integer LOW_W = 15;  // P 2^15 has no bits below 2^15
  localparam integer HIGH_W = ACC_W + 1;
  localparam integer SCALED_W = HALF_W + 63;  // f 2^(31 - E)
  localparam integer SCALED_TOP_W = SCALED_W - LOW_W - ACC_W + 1;
  localparam integer NEAR_HIGH_W = 24;
  localparam integer NEAR_W = LOW_W + NEAR_HIGH_W;  // d in two's complement while |d| <= 2^37
  localparam integer LIMIT_BIT = 22;  // 2^37 / 2^15
  localparam integer HIGH_TOP_W = HIGH_W - LIMIT_BIT;
  localparam integer MAG_W = 38;
  localparam integer LIMB_W = 16;
  localparam integer SQ_PROD_W = 2 * LIMB_W;
  localparam integer SQ_ACC_W = 36;
  localparam [5:0] LAST_ROW = 6'd63;
  localparam [HIGH_W-1:0] HIGH_AT_LIMIT = 40'd1 << LIMIT_BIT;
  localparam [3:0] LAST_STEP = 4'd11;
  localparam [SQ_ACC_W-1:0] LIMIT_TOP = 36'd1024;  // 2^74 / 2^64

  // PRODUCTS
  wire signed [HALF_W-1:0] c_re = check_c[15:0];
  wire signed [HALF_W-1:0] c_im = check_c[31:16];
  wire signed [HALF_W-1:0] w_re = check_w[15:0];
  wire signed [HALF_W-1:0] w_im = check_w[31:16];

  reg signed  [PROD_W-1:0] prod_rr_s1;
  reg signed  [PROD_W-1:0] prod_ii_s1;
  reg signed  [PROD_W-1:0] prod_ri_s1;
  reg signed  [PROD_W-1:0] prod_ir_s1;

  always @(posedge clk) begin
    prod_rr_s1 <= c_re * w_re;
    prod_ii_s1 <= c_im * w_im;
    prod_ri_s1 <= c_re * w_im;
    prod_ir_s1 <= c_im * w_re;
  end

  // TERM OF conj(C) W
  reg signed [TERM_W-1:0] term_re_s2;
  reg signed [TERM_W-1:0] term_im_s2;

  always @(posedge clk) begin
    term_re_s2 <= {prod_rr_s1[PROD_W-1], prod_rr_s1} + {prod_ii_s1[PROD_W-1], prod_ii_s1};
    term_im_s2 <= {prod_ri_s1[PROD_W-1], prod_ri_s1} - {prod_ir_s1[PROD_W-1], prod_ir_s1};
  end

  // TERM TAGS
  reg [2:0] term_valid;
  reg       beam_s1;
  reg       beam_s2;
  reg       beam_s3;
  reg [1:0] col_s1;
  reg [1:0] col_s2;
  reg [1:0] col_s3;
  reg       first_s1;
  reg       first_s2;
  reg       last_s1;
  reg       last_s2;
  reg       last_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      term_valid <= 3'b000;
    end else if (check_flush) begin
      term_valid <= 3'b000;
    end else begin
      term_valid <= {term_valid[1:0], check_valid};
    end
  end

  always @(posedge clk) begin
    beam_s1  <= check_beam;
    col_s1   <= check_col;
    first_s1 <= check_row == 6'd0;
    last_s1  <= check_row == LAST_ROW;
    beam_s2  <= beam_s1;
    col_s2   <= col_s1;
    first_s2 <= first_s1;
    last_s2  <= last_s1;
    beam_s3  <= beam_s2;
    col_s3   <= col_s2;
    last_s3  <= last_s2;
  end

  // ACCUMULATION
  reg signed  [ACC_W-1:0] acc_re_s3;
  reg signed  [ACC_W-1:0] acc_im_s3;
  wire signed [ACC_W-1:0] acc_re_base = first_s2 ? {ACC_W{1'b0}} : acc_re_s3;
  wire signed [ACC_W-1:0] acc_im_base = first_s2 ? {ACC_W{1'b0}} : acc_im_s3;

  always @(posedge clk) begin
    if (term_valid[1]) begin
      acc_re_s3 <= acc_re_base + {{(ACC_W - TERM_W) {term_re_s2[TERM_W-1]}}, term_re_s2};
      acc_im_s3 <= acc_im_base + {{(ACC_W - TERM_W) {term_im_s2[TERM_W-1]}}, term_im_s2};
    end
  end

  // RESPONSE TERM
  // x = f 2^(31 - E) is split at 2^15 into x_high and x_low. x_high is kept in
  // the width of P, plus one for the borrow of x_low. A larger x_high flags the
  // column, because |d| then exceeds 2^37 whatever P is.
  wire [31:0] f_word = cfg_f[32*{beam_s2, col_s2}+:32];
  wire [5:0] beam_exp = beam_s2 ? check_exp[11:6] : check_exp[5:0];
  wire [5:0] f_shift = 6'd31 - beam_exp;
  wire [SCALED_W-1:0] scaled_re = {{(SCALED_W - HALF_W) {f_word[15]}}, f_word[15:0]} << f_shift;
  wire [SCALED_W-1:0] scaled_im = {{(SCALED_W - HALF_W) {f_word[31]}}, f_word[31:16]} << f_shift;

  function scaled_big;
    input [SCALED_TOP_W-1:0] top;  // bits from the sign of x_high up
    begin
      scaled_big = (top != {SCALED_TOP_W{1'b0}}) && (top != {SCALED_TOP_W{1'b1}});
    end
  endfunction

  function [HIGH_W-1:0] scaled_high;
    input [LOW_W+ACC_W-1:0] value;
    begin
      scaled_high = {value[LOW_W+ACC_W-1], value[LOW_W+:ACC_W]} +
          {{(HIGH_W - 1) {1'b0}}, value[LOW_W-1:0] != {LOW_W{1'b0}}};
    end
  endfunction

  reg [HIGH_W-1:0] resp_high_re_s3;
  reg [HIGH_W-1:0] resp_high_im_s3;
  reg [ LOW_W-1:0] resp_low_re_s3;
  reg [ LOW_W-1:0] resp_low_im_s3;
  reg              resp_big_s3;

  always @(posedge clk) begin
    resp_high_re_s3 <= scaled_high(scaled_re[LOW_W+ACC_W-1:0]);
    resp_high_im_s3 <= scaled_high(scaled_im[LOW_W+ACC_W-1:0]);
    resp_low_re_s3 <= scaled_re[LOW_W-1:0];
    resp_low_im_s3 <= scaled_im[LOW_W-1:0];
    resp_big_s3 <= scaled_big(
        scaled_re[SCALED_W-1:LOW_W+ACC_W-1]
    ) || scaled_big(
        scaled_im[SCALED_W-1:LOW_W+ACC_W-1]
    );
  end

  // DIFFERENCE
  // d = P 2^15 - x = (P - x_high - borrow) 2^15 + (-x_low mod 2^15)
  reg               diff_valid_s4;
  reg  [HIGH_W-1:0] diff_high_re_s4;
  reg  [HIGH_W-1:0] diff_high_im_s4;
  reg  [ LOW_W-1:0] diff_low_re_s4;
  reg  [ LOW_W-1:0] diff_low_im_s4;
  reg               diff_big_s4;
  reg               diff_beam_s4;
  reg  [       1:0] diff_col_s4;
  wire              column_end = term_valid[2] && last_s3;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_valid_s4 <= 1'b0;
    end else begin
      diff_valid_s4 <= column_end && !check_flush;
    end
  end

  always @(posedge clk) begin
    if (column_end) begin
      diff_high_re_s4 <= {acc_re_s3[ACC_W-1], acc_re_s3} - resp_high_re_s3;
      diff_high_im_s4 <= {acc_im_s3[ACC_W-1], acc_im_s3} - resp_high_im_s3;
      diff_low_re_s4  <= {LOW_W{1'b0}} - resp_low_re_s3;
      diff_low_im_s4  <= {LOW_W{1'b0}} - resp_low_im_s3;
      diff_big_s4     <= resp_big_s3;
      diff_beam_s4    <= beam_s3;
      diff_col_s4     <= col_s3;
    end
  end

  // MAGNITUDE
  // A d whose high part lies outside -2^22..2^22 exceeds 2^37 and fails. Any
  // other d fits 39 bits, and its square decides.
  function near_limit;
    input [HIGH_W-1:0] high;
    reg [HIGH_TOP_W-1:0] top;
    begin
      top = high[HIGH_W-1:LIMIT_BIT];
      near_limit = (top == {HIGH_TOP_W{1'b0}}) || (&top) || (high == HIGH_AT_LIMIT);
    end
  endfunction

  // The negation needs only the low bits, because |d| fits them.
  function [MAG_W-1:0] magnitude;
    input [NEAR_W-1:0] value;
    begin
      magnitude = value[NEAR_W-1] ? {MAG_W{1'b0}} - value[MAG_W-1:0] : value[MAG_W-1:0];
    end
  endfunction

  wire [NEAR_W-1:0] near_re = {diff_high_re_s4[NEAR_HIGH_W-1:0], diff_low_re_s4};
  wire [NEAR_W-1:0] near_im = {diff_high_im_s4[NEAR_HIGH_W-1:0], diff_low_im_s4};
  wire              near_ok_re = near_limit(diff_high_re_s4);
  wire              near_ok_im = near_limit(diff_high_im_s4);

  reg  [ MAG_W-1:0] mag_re_s5;
  reg  [ MAG_W-1:0] mag_im_s5;
  reg               mag_big_s5;
  reg               mag_beam_s5;
  reg  [       1:0] mag_col_s5;

  always @(posedge clk) begin
    if (diff_valid_s4) begin
      mag_re_s5   <= magnitude(near_re);
      mag_im_s5   <= magnitude(near_im);
      mag_big_s5  <= diff_big_s4 || !near_ok_re || !near_ok_im;
      mag_beam_s5 <= diff_beam_s4;
      mag_col_s5  <= diff_col_s4;
    end
  end

  // SQUARES
  // re(d)^2 + im(d)^2 is summed limb by limb from the bottom on one 16 x 16
  // multiplier. The running sum keeps the carry into the next limb, and the
  // limbs below 2^64 are only tested for zero.
  function [7:0] step_code;  // part, limb x, limb y, doubled, limb end, last
    input [3:0] step;
    begin
      case (step)
        4'd0: step_code = {1'b0, 2'd0, 2'd0, 3'b000};
        4'd1: step_code = {1'b1, 2'd0, 2'd0, 3'b010};
        4'd2: step_code = {1'b0, 2'd0, 2'd1, 3'b100};
        4'd3: step_code = {1'b1, 2'd0, 2'd1, 3'b110};
        4'd4: step_code = {1'b0, 2'd0, 2'd2, 3'b100};
        4'd5: step_code = {1'b0, 2'd1, 2'd1, 3'b000};
        4'd6: step_code = {1'b1, 2'd0, 2'd2, 3'b100};
        4'd7: step_code = {1'b1, 2'd1, 2'd1, 3'b010};
        4'd8: step_code = {1'b0, 2'd1, 2'd2, 3'b100};
        4'd9: step_code = {1'b1, 2'd1, 2'd2, 3'b110};
        4'd10: step_code = {1'b0, 2'd2, 2'd2, 3'b000};
        default: step_code = {1'b1, 2'd2, 2'd2, 3'b001};
      endcase
    end
  endfunction

  function [LIMB_W-1:0] limb;
    input [MAG_W-1:0] value;
    input [1:0] index;
    begin
      case (index)
        2'd0: limb = value[LIMB_W-1:0];
        2'd1: limb = value[2*LIMB_W-1:LIMB_W];
        default: limb = {{(3 * LIMB_W - MAG_W) {1'b0}}, value[MAG_W-1:2*LIMB_W]};
      endcase
    end
  endfunction

  reg  [      3:0] sq_step;
  reg              sq_busy;
  wire [      7:0] sq_code = step_code(sq_step);
  wire [MAG_W-1:0] sq_part = sq_code[7] ? mag_im_s5 : mag_re_s5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_busy <= 1'b0;
      sq_step <= 4'd0;
    end else if (check_flush) begin
      sq_busy <= 1'b0;
      sq_step <= 4'd0;
    end else if (diff_valid_s4) begin
      sq_busy <= 1'b1;
      sq_step <= 4'd0;
    end else if (sq_busy) begin
      sq_step <= sq_step + 4'd1;
      if (sq_step == LAST_STEP) begin
        sq_busy <= 1'b0;
      end
    end
  end

  // operands, product, sum
  reg [LIMB_W-1:0] sq_x_q1;
  reg [LIMB_W-1:0] sq_y_q1;
  reg [3:0] sq_flag_q1;  // first, doubled, limb end, last
  reg [SQ_PROD_W-1:0] sq_prod_q2;
  reg [3:0] sq_flag_q2;
  reg [SQ_ACC_W-1:0] sq_sum_q3;
  reg sq_sticky_q3;
  reg sq_shift_q3;
  reg [2:0] sq_valid;
  reg sq_last_q3;

  wire [SQ_ACC_W-LIMB_W-1:0] sq_carry = sq_sum_q3[SQ_ACC_W-1:LIMB_W];
  wire [SQ_ACC_W-1:0] sq_kept = sq_shift_q3 ? {{LIMB_W{1'b0}}, sq_carry} : sq_sum_q3;
  wire [SQ_ACC_W-1:0] sq_base = sq_flag_q2[3] ? {SQ_ACC_W{1'b0}} : sq_kept;
  wire [SQ_PROD_W:0] sq_term = sq_flag_q2[2] ? {sq_prod_q2, 1'b0} : {1'b0, sq_prod_q2};
  wire [SQ_ACC_W-1:0] sq_addend = {{(SQ_ACC_W - SQ_PROD_W - 1) {1'b0}}, sq_term};
  wire sq_dropped = sq_shift_q3 && (sq_sum_q3[LIMB_W-1:0] != {LIMB_W{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sq_valid <= 3'b000;
    end else if (check_flush) begin
      sq_valid <= 3'b000;
    end else begin
      sq_valid <= {sq_valid[1:0], sq_busy};
    end
  end

  always @(posedge clk) begin
    sq_x_q1    <= limb(sq_part, sq_code[6:5]);
    sq_y_q1    <= limb(sq_part, sq_code[4:3]);
    sq_flag_q1 <= {sq_step == 4'd0, sq_code[2:0]};
    sq_prod_q2 <= sq_x_q1 * sq_y_q1;
    sq_flag_q2 <= sq_flag_q1;
    if (sq_valid[1]) begin
      sq_sum_q3    <= sq_base + sq_addend;
      sq_sticky_q3 <= !sq_flag_q2[3] && (sq_sticky_q3 || sq_dropped);
      sq_shift_q3  <= sq_flag_q2[1];
    end
    sq_last_q3 <= sq_valid[1] && sq_flag_q2[0];
  end

  // COLUMN RESULT
  // Only columns k < K of the beam are checked, although every column is summed.
  wire [2:0] beam_k = mag_beam_s5 ? cfg_k[5:3] : cfg_k[2:0];
  wire column_used = {1'b0, mag_col_s5} < beam_k;
  wire column_miss = mag_big_s5 || (sq_sum_q3 > LIMIT_TOP) ||
      (sq_sum_q3 == LIMIT_TOP && sq_sticky_q3);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      check_fault <= 2'b00;
    end else if (check_flush || check_clear) begin
      check_fault <= 2'b00;
    end else if (sq_valid[2] && sq_last_q3 && column_used && column_miss) begin
      check_fault <= check_fault | (2'b01 << mag_beam_s5);
    end
  end

endmodule
