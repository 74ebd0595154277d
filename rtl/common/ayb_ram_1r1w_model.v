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

  // A read of the word written in the same cycle returns the old word
  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
