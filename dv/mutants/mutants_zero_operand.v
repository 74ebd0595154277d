// Float adder and multiplier with one operand tied to a zero exponent, for equivalence proofs.
module mutants_zero_operand #(
    parameter [23:0] FRACTION = 24'd0
) (
    input  wire        clk,
    input  wire        sign,
    input  wire [31:0] x,
    input  wire        sub,
    output wire [31:0] add_first,
    output wire [31:0] add_second,
    output wire [31:0] mul_first,
    output wire [31:0] mul_second
);

  wire [31:0] zero = {sign, 7'd0, FRACTION};

  ayb_fp_add u_add_first (
      .clk(clk),
      .a  (zero),
      .b  (x),
      .sub(sub),
      .s  (add_first)
  );

  ayb_fp_add u_add_second (
      .clk(clk),
      .a  (x),
      .b  (zero),
      .sub(sub),
      .s  (add_second)
  );

  ayb_fp_mul u_mul_first (
      .clk(clk),
      .a  (zero),
      .b  (x),
      .p  (mul_first)
  );

  ayb_fp_mul u_mul_second (
      .clk(clk),
      .a  (x),
      .b  (zero),
      .p  (mul_second)
  );

endmodule
