// Behavioral model of the ASAP7 fakeram7_256x32 macro for gate-level simulation.
module fakeram7_256x32 (
    input  wire        clk,
    input  wire        ce_in,
    input  wire        we_in,
    input  wire [ 7:0] addr_in,
    input  wire [31:0] wd_in,
    output wire [31:0] rd_out
);

  ayb_ram_sp_model #(
      .DEPTH (256),
      .ADDR_W(8),
      .DATA_W(32)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
