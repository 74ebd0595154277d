// Register-file wrapper, one read and one write port: read data valid in the cycle after the read only.
module ayb_ram_1r1w #(
    parameter integer DEPTH = 128,
    parameter integer ADDR_W = 7,
    parameter integer DATA_W = 64
) (
    input  wire              clk,
    input  wire              re,
    input  wire [ADDR_W-1:0] raddr,
    output wire [DATA_W-1:0] rdata,
    input  wire              we,
    input  wire [ADDR_W-1:0] waddr,
    input  wire [DATA_W-1:0] wdata
);

`ifdef AYB_ASAP7_MACROS
  generate
    if (DEPTH == 128 && DATA_W == 64) begin : g_fakeregfile_128x64
      fakeregfile_128x64 u_macro (
          .rclk     (clk),
          .wclk     (clk),
          .ren_in   (re),
          .raddr_in (raddr),
          .rdata_out(rdata),
          .wen_in   (we),
          .waddr_in (waddr),
          .wdata_in (wdata),
          .wmask_in ({DATA_W{1'b1}})
      );
    end else begin : g_unmapped
      // No macro of this shape: synthesis refuses arrays over its memory limit.
      ayb_ram_1r1w_model #(
          .DEPTH (DEPTH),
          .ADDR_W(ADDR_W),
          .DATA_W(DATA_W)
      ) u_model (
          .clk  (clk),
          .re   (re),
          .raddr(raddr),
          .rdata(rdata),
          .we   (we),
          .waddr(waddr),
          .wdata(wdata)
      );
    end
  endgenerate
`else
  ayb_ram_1r1w_model #(
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W),
      .DATA_W(DATA_W)
  ) u_model (
      .clk  (clk),
      .re   (re),
      .raddr(raddr),
      .rdata(rdata),
      .we   (we),
      .waddr(waddr),
      .wdata(wdata)
  );
`endif

endmodule
