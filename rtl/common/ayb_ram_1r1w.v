// Register-file wrapper with one read port and one write port, one clock of read latency.
module ayb_ram_1r1w #(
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

  // BEHAVIORAL MODEL
  // A read of the address written in the same cycle returns the old word.
  reg [DATA_W-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
    if (re) begin
      rdata <= mem[raddr];
    end
  end

endmodule
