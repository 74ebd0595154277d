// Behavioral model of the 1R1W register-file macros.
module ayb_ram_1r1w_model #(
    parameter integer DEPTH = 128,
    parameter integer ADDR_W = 7,
    parameter integer DATA_W = 64
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output reg  [DATA_W-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [DATA_W-1:0] wdata
);

  reg [DATA_W-1:0] mem[0:DEPTH-1];

  // A read of the word written in the same cycle returns the old word. A cycle
  // without a read makes the read data unknown, as on the macros, so a unit that
  // used it later than the cycle after its read would see the change here.
  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata <= mem[raddr];
    end else begin
      rdata <= {DATA_W{1'bx}};
    end
  end

endmodule
