// One registered level of the combiner adder tree: adjacent pairs summed at full width.
module ayb_cmb_add_level #(
    parameter integer COUNT = 128,  // inputs, even
    parameter integer IN_W  = 33
) (
    input  wire                            clk,
    input  wire [          COUNT*IN_W-1:0] cmb_sum_in,
    output wire [(COUNT/2)*(IN_W + 1)-1:0] cmb_sum_out
);

  localparam integer OUT_W = IN_W + 1;

  genvar n;
  generate
    for (n = 0; n < COUNT / 2; n = n + 1) begin : g_node
      wire [ IN_W-1:0] cmb_a = cmb_sum_in[IN_W*(2*n)+:IN_W];
      wire [ IN_W-1:0] cmb_b = cmb_sum_in[IN_W*(2*n+1)+:IN_W];
      reg  [OUT_W-1:0] cmb_sum;

      always @(posedge clk) begin
        cmb_sum <= {cmb_a[IN_W-1], cmb_a} + {cmb_b[IN_W-1], cmb_b};
      end

      assign cmb_sum_out[OUT_W*n+:OUT_W] = cmb_sum;
    end
  endgenerate

endmodule
