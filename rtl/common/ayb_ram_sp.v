// One-port RAM wrapper with one clock of read latency and no write mask.
module ayb_ram_sp #(
    parameter integer DEPTH = 64,
    parameter integer ADDR_W = 6,
    parameter integer DATA_W = 256
) (
    input  wire              clk,
    input  wire              ce,
    input  wire              we,
    input  wire [ADDR_W-1:0] addr,
    input  wire [DATA_W-1:0] wdata,
    output reg  [DATA_W-1:0] rdata
);

  // BEHAVIORAL MODEL
  // A read returns the word in the next cycle. A write cycle leaves rdata
  // unchanged, as on the ASAP7 fakeram macros.
  reg [DATA_W-1:0] mem[0:DEPTH-1];

  always @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
