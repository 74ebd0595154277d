// Leading-zero count by a tree and left normalization by a barrel shifter.
module ayb_fp_norm #(
    parameter integer WIDTH   = 32,
    parameter integer COUNT_W = 5    // 2^(COUNT_W-1) < WIDTH <= 2^COUNT_W
) (
    input  wire [  WIDTH-1:0] value,
    output wire [  WIDTH-1:0] normalized,
    output wire [COUNT_W-1:0] count,
    output wire               zero
);

  localparam integer PAD_W = 1 << COUNT_W;

  // Zeros below the value keep the count of a nonzero value unchanged.
  wire [PAD_W-1:0] norm_padded;

  generate
    if (PAD_W > WIDTH) begin : g_pad
      assign norm_padded = {value, {(PAD_W - WIDTH) {1'b0}}};
    end else begin : g_exact
      assign norm_padded = value;
    end
  endgenerate

  // COUNT TREE
  // Level l holds, for every group of 2^l bits, whether the group has a one and
  // how many zeros lead it. A zero value counts 2^COUNT_W - 1.
  genvar l;
  genvar g;
  generate
    for (l = 1; l <= COUNT_W; l = l + 1) begin : g_level
      localparam integer GROUPS = PAD_W >> l;
      wire [  GROUPS-1:0] level_valid;
      wire [GROUPS*l-1:0] level_count;
      for (g = 0; g < GROUPS; g = g + 1) begin : g_group
        if (l == 1) begin : g_leaf
          assign level_valid[g] = norm_padded[2*g+1] | norm_padded[2*g];
          assign level_count[g] = ~norm_padded[2*g+1];
        end else begin : g_merge
          wire high_valid = g_level[l-1].level_valid[2*g+1];
          wire [l-2:0] high_count = g_level[l-1].level_count[(2*g+1)*(l-1)+:(l-1)];
          wire [l-2:0] low_count = g_level[l-1].level_count[(2*g)*(l-1)+:(l-1)];
          assign level_valid[g] = high_valid | g_level[l-1].level_valid[2*g];
          assign level_count[g*l+:l] = high_valid ? {1'b0, high_count} : {1'b1, low_count};
        end
      end
    end
  endgenerate

  assign count = g_level[COUNT_W].level_count;
  assign zero = ~g_level[COUNT_W].level_valid;

  // SHIFT
  assign normalized = value << count;

endmodule
