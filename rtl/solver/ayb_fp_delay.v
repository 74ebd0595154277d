// Fixed delay line for operands that wait beside an operator pipeline.
module ayb_fp_delay #(
    parameter integer WIDTH = 32,
    parameter integer DEPTH = 1
) (
    input  wire             clk,
    input  wire [WIDTH-1:0] din,
    output wire [WIDTH-1:0] dout
);

  reg [WIDTH-1:0] delay_pipe[0:DEPTH-1];

  integer i;

  always @(posedge clk) begin
    delay_pipe[0] <= din;
    for (i = 1; i < DEPTH; i = i + 1) begin
      delay_pipe[i] <= delay_pipe[i-1];
    end
  end

  assign dout = delay_pipe[DEPTH-1];

endmodule
