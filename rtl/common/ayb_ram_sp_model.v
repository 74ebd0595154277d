// Behavioral model of the one-port RAM macros.
module ayb_ram_sp_model #(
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

  reg [DATA_W-1:0] mem[0:DEPTH-1];

  // A write cycle leaves the read data unchanged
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
