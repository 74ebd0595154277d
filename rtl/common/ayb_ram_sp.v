// One-port RAM wrapper: read data valid in the cycle after the read only, no write mask.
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
    output wire [DATA_W-1:0] rdata
);

`ifdef AYB_ASAP7_MACROS
  generate
    if (DEPTH == 64 && DATA_W == 256) begin : g_fakeram_64x256
      fakeram7_64x256 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else if (DEPTH == 256 && DATA_W == 32) begin : g_fakeram_256x32
      fakeram7_256x32 u_macro (
          .clk    (clk),
          .ce_in  (ce),
          .we_in  (we),
          .addr_in(addr),
          .wd_in  (wdata),
          .rd_out (rdata)
      );
    end else begin : g_unmapped
      // No macro of this shape: synthesis refuses arrays over its memory limit.
      ayb_ram_sp_model #(
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .DATA_W(DATA_W)
      ) u_model (
          .clk  (clk),
          .ce   (ce),
          .we   (we),
          .addr (addr),
          .wdata(wdata),
          .rdata(rdata)
      );
    end
  endgenerate
`else
  ayb_ram_sp_model #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_model (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );
`endif

endmodule
