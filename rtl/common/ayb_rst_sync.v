// Reset synchronizer: asynchronous assertion, release after two clock edges.
module ayb_rst_sync (
    input  wire clk,
    input  wire rst_n,
    output wire rst_sync_n
);

  reg sync_first_q;
  reg sync_second_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sync_first_q  <= 1'b0;
      sync_second_q <= 1'b0;
    end else begin
      sync_first_q  <= 1'b1;
      sync_second_q <= sync_first_q;
    end
  end

  assign rst_sync_n = sync_second_q;

endmodule
