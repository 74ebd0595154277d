// Pivot check and reciprocal pivot: one rsqrt pipeline squared by one multiply.
module ayb_solver_pivot (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        piv_flush,
    // MAIN FACTORIZATION
    input  wire        main_req,
    input  wire [ 5:0] main_idx,
    input  wire [31:0] main_value,
    output reg         main_valid,
    output reg  [ 5:0] main_idx_out,
    output reg  [31:0] main_q,
    output reg         main_bad,
    output reg         main_nf,
    // CONSTRAINT SOLVE
    input  wire        gram_req,
    input  wire        gram_beam,
    input  wire [31:0] gram_value,
    output reg         gram_valid,
    output reg         gram_beam_out,
    output reg  [31:0] gram_q,
    output reg         gram_bad
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LAT = AYB_FP_RSQRT_LAT + AYB_FP_MUL_LAT;
  localparam [6:0] EXP_NF = AYB_FP_EXP_NF[6:0];

  // A good pivot is finite, not zero and positive.
  function pivot_bad;
    input [7:0] sign_exp;
    begin
      pivot_bad = sign_exp[7] || (sign_exp[6:0] == 7'd0) || (sign_exp[6:0] == EXP_NF);
    end
  endfunction

  // INPUT REGISTER
  // The two requesters never overlap, the main factorization has priority.
  reg        piv_valid_s1;
  reg        piv_main_s1;
  reg [ 5:0] piv_tag_s1;
  reg [31:0] piv_value_s1;
  reg        piv_bad_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_valid_s1 <= 1'b0;
    end else begin
      piv_valid_s1 <= (main_req | gram_req) & ~piv_flush;
    end
  end

  always @(posedge clk) begin
    piv_main_s1  <= main_req;
    piv_tag_s1   <= main_req ? main_idx : {5'd0, gram_beam};
    piv_value_s1 <= main_req ? main_value : gram_value;
    piv_bad_s1   <= pivot_bad(main_req ? main_value[31:24] : gram_value[31:24]);
  end

  // RSQRT AND SQUARE
  wire [31:0] piv_root;
  wire [31:0] piv_recip;

  ayb_fp_rsqrt u_rsqrt (
      .clk(clk),
      .a  (piv_value_s1),
      .r  (piv_root)
  );

  ayb_fp_mul u_square (
      .clk(clk),
      .a  (piv_root),
      .b  (piv_root),
      .p  (piv_recip)
  );

  // TAGS
  reg     [LAT-1:0] piv_valid_pipe;
  reg     [    7:0] piv_tag_pipe   [0:LAT-1];  // main, bad, index
  integer           stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_valid_pipe <= {LAT{1'b0}};
    end else if (piv_flush) begin
      piv_valid_pipe <= {LAT{1'b0}};
    end else begin
      piv_valid_pipe <= {piv_valid_pipe[LAT-2:0], piv_valid_s1};
    end
  end

  always @(posedge clk) begin
    piv_tag_pipe[0] <= {piv_main_s1, piv_bad_s1, piv_tag_s1};
    for (stage = 1; stage < LAT; stage = stage + 1) begin
      piv_tag_pipe[stage] <= piv_tag_pipe[stage-1];
    end
  end

  wire       out_valid = piv_valid_pipe[LAT-1];
  wire [7:0] out_tag = piv_tag_pipe[LAT-1];

  // OUTPUT REGISTERS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      main_valid <= 1'b0;
      gram_valid <= 1'b0;
    end else begin
      main_valid <= out_valid & out_tag[7] & ~piv_flush;
      gram_valid <= out_valid & ~out_tag[7] & ~piv_flush;
    end
  end

  always @(posedge clk) begin
    if (out_valid) begin
      if (out_tag[7]) begin
        main_idx_out <= out_tag[5:0];
        main_bad <= out_tag[6];
        main_nf <= (piv_recip[30:24] == EXP_NF);
        main_q <= piv_recip;
      end else begin
        gram_beam_out <= out_tag[0];
        gram_bad <= out_tag[6];
        gram_q <= piv_recip;
      end
    end
  end

endmodule
