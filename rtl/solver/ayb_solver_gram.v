// Constraint solve of both beams: 4 x 4 Gram factorization and substitutions from a fixed operation list.
module ayb_solver_gram (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          gram_flush,
    input  wire          gram_start,
    output wire          gram_done,
    input  wire [   5:0] cfg_k,
    input  wire [1279:0] buf_g,
    input  wire [ 511:0] load_f,
    // PIVOT UNIT
    output reg           gram_piv_req,
    output reg           gram_piv_beam,
    output reg  [  31:0] gram_piv_value,
    input  wire          gram_piv_valid,
    input  wire          gram_piv_beam_in,
    input  wire [  31:0] gram_piv_q,
    input  wire          gram_piv_bad,
    // RESULTS
    output wire [ 511:0] gram_g,
    output reg  [   1:0] gram_fault,
    output reg  [   1:0] gram_nf
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer REGS = 30;
  localparam integer CODE_W = 26;
  localparam integer GRAM_E = 10;  // upper-triangle entries per beam
  localparam integer CMS_LAT = AYB_FP_CMSUB_LAT;
  localparam integer MUL_LAT = AYB_FP_MUL_LAT;
  localparam integer REG_Z = 16;
  localparam [4:0] REG_G = 5'd20;
  localparam [1:0] OP_CMS = 2'd0;
  localparam [1:0] OP_PIV = 2'd1;
  localparam [1:0] OP_MULQ = 2'd2;
  localparam [1:0] OP_END = 2'd3;
  localparam [63:0] NEG_MASK = {1'b1, 31'd0, 1'b1, 31'd0};
  localparam [63:0] CONJ_MASK = {1'b1, 63'd0};
  localparam [63:0] ONE = {32'd0, AYB_FP_ONE};

  // OPERATION LIST
  // Registers: 0..9 lower triangle of H in row order, 10..15 the scaled column
  // values m, 16..19 z, 20..23 g, 24..27 the reciprocal pivots P, 28 the back
  // substitution sum, 29 zero. Fields: barrier, operation, real result,
  // conjugate y, negate y, y, x, acc, destination.
  function [CODE_W-1:0] gram_code;
    input [5:0] pc;
    begin
      case (pc)
        6'd0: gram_code = {1'b1, 2'd1, 1'b0, 1'b0, 1'b0, 5'd29, 5'd29, 5'd0, 5'd24};  // pivot 0
        6'd1: gram_code = {1'b1, 2'd0, 1'b0, 1'b0, 1'b0, 5'd24, 5'd1, 5'd29, 5'd10};  // m10
        6'd2: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b0, 5'd24, 5'd3, 5'd29, 5'd11};  // m20
        6'd3: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b0, 5'd24, 5'd6, 5'd29, 5'd13};  // m30
        6'd4: gram_code = {1'b1, 2'd0, 1'b1, 1'b1, 1'b1, 5'd1, 5'd10, 5'd2, 5'd2};  // H11
        6'd5: gram_code = {1'b0, 2'd0, 1'b0, 1'b1, 1'b1, 5'd1, 5'd11, 5'd4, 5'd4};  // H21
        6'd6: gram_code = {1'b0, 2'd0, 1'b0, 1'b1, 1'b1, 5'd1, 5'd13, 5'd7, 5'd7};  // H31
        6'd7: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b1, 5'd16, 5'd10, 5'd17, 5'd17};  // z1
        6'd8: gram_code = {1'b0, 2'd0, 1'b1, 1'b1, 1'b1, 5'd3, 5'd11, 5'd5, 5'd5};  // H22
        6'd9: gram_code = {1'b0, 2'd0, 1'b0, 1'b1, 1'b1, 5'd3, 5'd13, 5'd8, 5'd8};  // H32
        6'd10: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b1, 5'd16, 5'd11, 5'd18, 5'd18};  // z2
        6'd11: gram_code = {1'b0, 2'd0, 1'b1, 1'b1, 1'b1, 5'd6, 5'd13, 5'd9, 5'd9};  // H33
        6'd12: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b1, 5'd16, 5'd13, 5'd19, 5'd19};  // z3
        6'd13: gram_code = {1'b1, 2'd1, 1'b0, 1'b0, 1'b0, 5'd29, 5'd29, 5'd2, 5'd25};  // pivot 1
        6'd14: gram_code = {1'b1, 2'd0, 1'b0, 1'b0, 1'b0, 5'd25, 5'd4, 5'd29, 5'd12};  // m21
        6'd15: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b0, 5'd25, 5'd7, 5'd29, 5'd14};  // m31
        6'd16: gram_code = {1'b1, 2'd0, 1'b1, 1'b1, 1'b1, 5'd4, 5'd12, 5'd5, 5'd5};  // H22
        6'd17: gram_code = {1'b0, 2'd0, 1'b0, 1'b1, 1'b1, 5'd4, 5'd14, 5'd8, 5'd8};  // H32
        6'd18: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b1, 5'd17, 5'd12, 5'd18, 5'd18};  // z2
        6'd19: gram_code = {1'b0, 2'd0, 1'b1, 1'b1, 1'b1, 5'd7, 5'd14, 5'd9, 5'd9};  // H33
        6'd20: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b1, 5'd17, 5'd14, 5'd19, 5'd19};  // z3
        6'd21: gram_code = {1'b1, 2'd1, 1'b0, 1'b0, 1'b0, 5'd29, 5'd29, 5'd5, 5'd26};  // pivot 2
        6'd22: gram_code = {1'b1, 2'd0, 1'b0, 1'b0, 1'b0, 5'd26, 5'd8, 5'd29, 5'd15};  // m32
        6'd23: gram_code = {1'b1, 2'd0, 1'b1, 1'b1, 1'b1, 5'd8, 5'd15, 5'd9, 5'd9};  // H33
        6'd24: gram_code = {1'b0, 2'd0, 1'b0, 1'b0, 1'b1, 5'd18, 5'd15, 5'd19, 5'd19};  // z3
        6'd25: gram_code = {1'b1, 2'd1, 1'b0, 1'b0, 1'b0, 5'd29, 5'd29, 5'd9, 5'd27};  // pivot 3
        6'd26: gram_code = {1'b1, 2'd2, 1'b0, 1'b0, 1'b0, 5'd27, 5'd19, 5'd29, 5'd23};  // g3
        6'd27: gram_code = {1'b1, 2'd0, 1'b0, 1'b1, 1'b0, 5'd8, 5'd23, 5'd18, 5'd28};  // s-=g3H32
        6'd28: gram_code = {1'b1, 2'd2, 1'b0, 1'b0, 1'b0, 5'd26, 5'd28, 5'd29, 5'd22};  // g2
        6'd29: gram_code = {1'b1, 2'd0, 1'b0, 1'b1, 1'b0, 5'd7, 5'd23, 5'd17, 5'd28};  // s-=g3H31
        6'd30: gram_code = {1'b1, 2'd0, 1'b0, 1'b1, 1'b0, 5'd4, 5'd22, 5'd28, 5'd28};  // s-=g2H21
        6'd31: gram_code = {1'b1, 2'd2, 1'b0, 1'b0, 1'b0, 5'd25, 5'd28, 5'd29, 5'd21};  // g1
        6'd32: gram_code = {1'b1, 2'd0, 1'b0, 1'b1, 1'b0, 5'd6, 5'd23, 5'd16, 5'd28};  // s-=g3H30
        6'd33: gram_code = {1'b1, 2'd0, 1'b0, 1'b1, 1'b0, 5'd3, 5'd22, 5'd28, 5'd28};  // s-=g2H20
        6'd34: gram_code = {1'b1, 2'd0, 1'b0, 1'b1, 1'b0, 5'd1, 5'd21, 5'd28, 5'd28};  // s-=g1H10
        6'd35: gram_code = {1'b1, 2'd2, 1'b0, 1'b0, 1'b0, 5'd24, 5'd28, 5'd29, 5'd20};  // g0
        6'd36: gram_code = {1'b1, 2'd3, 1'b0, 1'b0, 1'b0, 5'd29, 5'd29, 5'd29, 5'd0};  // end
        default: gram_code = {1'b1, OP_END, 1'b0, 1'b0, 1'b0, 5'd0, 5'd0, 5'd0, 5'd0};
      endcase
    end
  endfunction

  // Upper-triangle index of G entry (k, l), k <= l.
  function integer gram_index;
    input [1:0] k;
    input [1:0] l;
    begin
      case ({
        k, l
      })
        4'b0000: gram_index = 0;
        4'b0001: gram_index = 1;
        4'b0010: gram_index = 2;
        4'b0011: gram_index = 3;
        4'b0101: gram_index = 4;
        4'b0110: gram_index = 5;
        4'b0111: gram_index = 6;
        4'b1010: gram_index = 7;
        4'b1011: gram_index = 8;
        default: gram_index = 9;
      endcase
    end
  endfunction

  reg [63:0] gram_reg0[0:REGS-1];
  reg [63:0] gram_reg1[0:REGS-1];

  // SEQUENCE
  reg gram_active;
  reg gram_second;  // beam 1 half of the current operation
  reg [5:0] gram_pc;
  reg [5:0] gram_inflight;
  wire [CODE_W-1:0] code = gram_code(gram_pc);
  wire code_wait = code[25];
  wire [1:0] code_op = code[24:23];
  wire code_real = code[22];
  wire code_conj = code[21];
  wire code_yneg = code[20];
  wire [4:0] code_y = code[19:15];
  wire [4:0] code_x = code[14:10];
  wire [4:0] code_acc = code[9:5];
  wire [4:0] code_dst = code[4:0];
  wire       can_issue = gram_active && (code_op != OP_END) &&
      (gram_second || !code_wait || (gram_inflight == 0));
  wire retire_cms;
  wire retire_mul;
  wire issue_beam = gram_second;

  wire [63:0] rd_acc = issue_beam ? gram_reg1[code_acc] : gram_reg0[code_acc];
  wire [63:0] rd_x = issue_beam ? gram_reg1[code_x] : gram_reg0[code_x];
  wire [63:0] rd_y_raw = issue_beam ? gram_reg1[code_y] : gram_reg0[code_y];
  wire [63:0] rd_y = code_yneg ? (rd_y_raw ^ NEG_MASK) : rd_y_raw;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_active <= 1'b0;
      gram_second <= 1'b0;
      gram_pc <= 6'd0;
      gram_inflight <= 6'd0;
    end else if (gram_flush) begin
      gram_active   <= 1'b0;
      gram_second   <= 1'b0;
      gram_inflight <= 6'd0;
    end else begin
      gram_inflight <= gram_inflight + {5'd0, can_issue} - {5'd0, retire_cms} -
          {5'd0, retire_mul} - {5'd0, gram_piv_valid};
      if (gram_start) begin
        gram_active <= 1'b1;
        gram_second <= 1'b0;
        gram_pc <= 6'd0;
      end else if (can_issue) begin
        gram_second <= ~gram_second;
        if (gram_second) begin
          gram_pc <= gram_pc + 6'd1;
        end
      end else if (gram_active && code_op == OP_END && gram_inflight == 0) begin
        gram_active <= 1'b0;
      end
    end
  end

  assign gram_done = !gram_active && !gram_start;

  // ISSUE REGISTERS
  reg        cms_in_valid;
  reg [63:0] cms_acc;
  reg [63:0] cms_x;
  reg [63:0] cms_y;
  reg        cms_conj;
  reg        mul_in_valid;
  reg [31:0] mul_p;
  reg [63:0] mul_s;
  reg [ 6:0] issue_tag;  // beam, real, destination

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cms_in_valid <= 1'b0;
      mul_in_valid <= 1'b0;
      gram_piv_req <= 1'b0;
    end else begin
      cms_in_valid <= can_issue && (code_op == OP_CMS) && !gram_flush;
      mul_in_valid <= can_issue && (code_op == OP_MULQ) && !gram_flush;
      gram_piv_req <= can_issue && (code_op == OP_PIV) && !gram_flush;
    end
  end

  always @(posedge clk) begin
    cms_acc <= rd_acc;
    cms_x <= rd_x;
    cms_y <= rd_y;
    cms_conj <= code_conj;
    mul_p <= rd_y[31:0];
    mul_s <= rd_x;
    issue_tag <= {issue_beam, code_real, code_dst};
    gram_piv_beam <= issue_beam;
    gram_piv_value <= rd_acc[31:0];
  end

  // OPERATORS
  wire [63:0] cms_r;
  wire [31:0] mul_re;
  wire [31:0] mul_im;

  ayb_fp_cmsub u_cmsub (
      .clk   (clk),
      .acc   (cms_acc),
      .x     (cms_x),
      .y     (cms_y),
      .conj_y(cms_conj),
      .r     (cms_r)
  );

  ayb_fp_mul u_mul_re (
      .clk(clk),
      .a  (mul_p),
      .b  (mul_s[31:0]),
      .p  (mul_re)
  );

  ayb_fp_mul u_mul_im (
      .clk(clk),
      .a  (mul_p),
      .b  (mul_s[63:32]),
      .p  (mul_im)
  );

  // RESULT TAGS
  reg     [CMS_LAT-1:0] cms_valid_pipe;
  reg     [        6:0] cms_tag_pipe   [0:CMS_LAT-1];
  reg     [MUL_LAT-1:0] mul_valid_pipe;
  reg     [        6:0] mul_tag_pipe   [0:MUL_LAT-1];
  reg     [        6:0] piv_dst_q      [        0:1];
  integer               stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cms_valid_pipe <= {CMS_LAT{1'b0}};
      mul_valid_pipe <= {MUL_LAT{1'b0}};
    end else if (gram_flush) begin
      cms_valid_pipe <= {CMS_LAT{1'b0}};
      mul_valid_pipe <= {MUL_LAT{1'b0}};
    end else begin
      cms_valid_pipe <= {cms_valid_pipe[CMS_LAT-2:0], cms_in_valid};
      mul_valid_pipe <= {mul_valid_pipe[MUL_LAT-2:0], mul_in_valid};
    end
  end

  always @(posedge clk) begin
    cms_tag_pipe[0] <= issue_tag;
    mul_tag_pipe[0] <= issue_tag;
    for (stage = 1; stage < CMS_LAT; stage = stage + 1) begin
      cms_tag_pipe[stage] <= cms_tag_pipe[stage-1];
    end
    for (stage = 1; stage < MUL_LAT; stage = stage + 1) begin
      mul_tag_pipe[stage] <= mul_tag_pipe[stage-1];
    end
    if (gram_piv_req) begin
      piv_dst_q[gram_piv_beam] <= issue_tag;
    end
  end

  assign retire_cms = cms_valid_pipe[CMS_LAT-1];
  assign retire_mul = mul_valid_pipe[MUL_LAT-1];
  wire [6:0] cms_tag = cms_tag_pipe[CMS_LAT-1];
  // The real-result flag only applies to the multiply-subtract.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] mul_tag = mul_tag_pipe[MUL_LAT-1];
  wire [6:0] piv_tag = piv_dst_q[gram_piv_beam_in];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [63:0] cms_word = cms_tag[5] ? {32'd0, cms_r[31:0]} : cms_r;
  wire [63:0] mul_word = {mul_im, mul_re};
  wire [63:0] piv_word = {32'd0, gram_piv_q};

  // REGISTER FILE
  integer k;
  integer l;
  wire [2:0] beam_k0 = cfg_k[2:0];
  wire [2:0] beam_k1 = cfg_k[5:3];

  always @(posedge clk) begin
    if (gram_start) begin
      for (k = 0; k < REGS; k = k + 1) begin
        gram_reg0[k] <= 64'd0;
        gram_reg1[k] <= 64'd0;
      end
      // H from G, with the identity beyond K
      for (l = 0; l < 4; l = l + 1) begin
        for (k = 0; k <= l; k = k + 1) begin
          if (l[2:0] >= beam_k0) begin
            gram_reg0[l*(l+1)/2+k] <= (k == l) ? ONE : 64'd0;
          end else if (k == l) begin
            gram_reg0[l*(l+1)/2+k] <= {32'd0, buf_g[64*gram_index(k[1:0], l[1:0])+:32]};
          end else begin
            gram_reg0[l*(l+1)/2+k] <= buf_g[64*gram_index(k[1:0], l[1:0])+:64] ^ CONJ_MASK;
          end
          if (l[2:0] >= beam_k1) begin
            gram_reg1[l*(l+1)/2+k] <= (k == l) ? ONE : 64'd0;
          end else if (k == l) begin
            gram_reg1[l*(l+1)/2+k] <= {32'd0, buf_g[64*(GRAM_E+gram_index(k[1:0], l[1:0]))+:32]};
          end else begin
            gram_reg1[l*(l+1)/2+k] <= buf_g[64*(GRAM_E+gram_index(k[1:0], l[1:0]))+:64] ^ CONJ_MASK;
          end
        end
        gram_reg0[REG_Z+l] <= load_f[64*l+:64];
        gram_reg1[REG_Z+l] <= load_f[64*(4+l)+:64];
      end
    end else begin
      if (retire_cms) begin
        if (cms_tag[6]) gram_reg1[cms_tag[4:0]] <= cms_word;
        else gram_reg0[cms_tag[4:0]] <= cms_word;
      end
      if (retire_mul) begin
        if (mul_tag[6]) gram_reg1[mul_tag[4:0]] <= mul_word;
        else gram_reg0[mul_tag[4:0]] <= mul_word;
      end
      if (gram_piv_valid) begin
        if (gram_piv_beam_in) gram_reg1[piv_tag[4:0]] <= piv_word;
        else gram_reg0[piv_tag[4:0]] <= piv_word;
      end
    end
  end

  // FAULTS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gram_fault <= 2'b00;
      gram_nf <= 2'b00;
    end else if (gram_start) begin
      gram_fault <= 2'b00;
      gram_nf <= 2'b00;
    end else begin
      if (gram_piv_valid && gram_piv_bad) begin
        gram_fault[gram_piv_beam_in] <= 1'b1;
      end
      if (retire_cms && ((cms_word[30:24] == AYB_FP_EXP_NF[6:0]) ||
                         (cms_word[62:56] == AYB_FP_EXP_NF[6:0]))) begin
        gram_nf[cms_tag[6]] <= 1'b1;
      end
      if (retire_mul && ((mul_re[30:24] == AYB_FP_EXP_NF[6:0]) ||
                         (mul_im[30:24] == AYB_FP_EXP_NF[6:0]))) begin
        gram_nf[mul_tag[6]] <= 1'b1;
      end
      if (gram_piv_valid && (gram_piv_q[30:24] == AYB_FP_EXP_NF[6:0])) begin
        gram_nf[gram_piv_beam_in] <= 1'b1;
      end
    end
  end

  genvar index;
  generate
    for (index = 0; index < 4; index = index + 1) begin : g_out
      assign gram_g[64*index+:64] = gram_reg0[REG_G+index];
      assign gram_g[64*(4+index)+:64] = gram_reg1[REG_G+index];
    end
  endgenerate

endmodule
