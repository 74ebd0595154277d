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

  // READ PORT AS THE MACROS
  // Every enabled cycle loads the read data, a write cycle with the addressed
  // word as it was before the write, and a cycle without ce makes it unknown.
  // A unit that used the read data later than the cycle after its read would
  // see the change here.
  always @(posedge clk) begin
    if (ce) begin
      rdata <= mem[addr];
      if (we) begin
        mem[addr] <= wdata;
      end
    end else begin
      rdata <= {DATA_W{1'bx}};
    end
  end

endmodule
