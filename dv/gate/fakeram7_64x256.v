// Behavioral model of the ASAP7 fakeram7_64x256 macro for gate-level simulation.
module fakeram7_64x256 (
    input  wire         clk,
    input  wire         ce_in,
    input  wire         we_in,
    input  wire [  5:0] addr_in,
    input  wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  ayb_ram_sp_model #(
      .DEPTH (64),
      .ADDR_W(6),
      .DATA_W(256)
  ) u_model (
      .clk  (clk),
      .ce   (ce_in),
      .we   (we_in),
      .addr (addr_in),
      .wdata(wd_in),
      .rdata(rd_out)
  );

endmodule
