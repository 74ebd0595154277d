// Solver lane: matrix banks, right-hand-side store and one complex multiply-subtract.
module ayb_solver_lane #(
    parameter integer TAG_W = 16
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             lane_flush,
    // ISSUE
    input  wire             op_valid,
    input  wire             op_ram_rd,
    input  wire             op_rhs_rd,
    input  wire [      7:0] op_ram_addr,
    input  wire [      5:0] op_rhs_addr,
    input  wire             op_acc_ram,
    input  wire             op_acc_rhs,
    input  wire             op_x_rhs,
    input  wire             op_y_ram,
    input  wire             op_conj,
    input  wire             op_wr_ram,
    input  wire             op_wr_rhs,
    input  wire [TAG_W-1:0] op_tag,
    // OPERANDS, ONE CYCLE AFTER ISSUE
    input  wire [     63:0] ext_acc,
    input  wire [     63:0] ext_x,
    input  wire [     63:0] ext_y,
    // LOAD PORT
    input  wire             load_ram_we,
    input  wire [      7:0] load_ram_addr,
    input  wire [     63:0] load_ram_data,
    input  wire             load_rhs_we,
    input  wire [      5:0] load_rhs_addr,
    input  wire [     63:0] load_rhs_data,
    // RESULT
    output wire             res_valid,
    output wire [TAG_W-1:0] res_tag,
    output wire [     63:0] res_data
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PIPE = AYB_FP_CMSUB_LAT + 1;  // RAM read and operator
  localparam integer BANK_DEPTH = 128;
  localparam integer BANK_ADDR_W = 7;
  localparam integer RHS_DEPTH = 64;
  localparam integer RHS_ADDR_W = 6;
  localparam integer CPLX_W = 64;

  // ISSUE REGISTER
  reg lane_acc_ram_s1;
  reg lane_acc_rhs_s1;
  reg lane_x_rhs_s1;
  reg lane_y_ram_s1;
  reg lane_conj_s1;
  reg lane_bank_s1;

  always @(posedge clk) begin
    lane_acc_ram_s1 <= op_acc_ram;
    lane_acc_rhs_s1 <= op_acc_rhs;
    lane_x_rhs_s1 <= op_x_rhs;
    lane_y_ram_s1 <= op_y_ram;
    lane_conj_s1 <= op_conj;
    lane_bank_s1 <= op_ram_addr[BANK_ADDR_W];
  end

  // WRITE-BACK PIPE
  reg     [ PIPE-1:0] lane_valid_pipe;
  reg     [ PIPE-1:0] lane_wr_ram_pipe;
  reg     [ PIPE-1:0] lane_wr_rhs_pipe;
  reg     [      7:0] lane_waddr_pipe  [0:PIPE-1];
  reg     [TAG_W-1:0] lane_tag_pipe    [0:PIPE-1];
  integer             stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane_valid_pipe <= {PIPE{1'b0}};
    end else if (lane_flush) begin
      lane_valid_pipe <= {PIPE{1'b0}};
    end else begin
      lane_valid_pipe <= {lane_valid_pipe[PIPE-2:0], op_valid};
    end
  end

  always @(posedge clk) begin
    lane_wr_ram_pipe   <= {lane_wr_ram_pipe[PIPE-2:0], op_wr_ram};
    lane_wr_rhs_pipe   <= {lane_wr_rhs_pipe[PIPE-2:0], op_wr_rhs};
    lane_waddr_pipe[0] <= op_wr_ram ? op_ram_addr : {2'b00, op_rhs_addr};
    lane_tag_pipe[0]   <= op_tag;
    for (stage = 1; stage < PIPE; stage = stage + 1) begin
      lane_waddr_pipe[stage] <= lane_waddr_pipe[stage-1];
      lane_tag_pipe[stage]   <= lane_tag_pipe[stage-1];
    end
  end

  wire              lane_done_valid = lane_valid_pipe[PIPE-1];
  wire [       7:0] lane_done_addr = lane_waddr_pipe[PIPE-1];
  wire [      63:0] lane_result;

  // MATRIX BANKS
  wire [CPLX_W-1:0] lane_bank_rdata                           [0:1];
  // Observed by the bound checker only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       1:0] lane_bank_re;
  wire [       1:0] lane_bank_we_res;
  wire [       1:0] lane_bank_we_load;
  /* verilator lint_on UNUSEDSIGNAL */
  genvar bank;
  generate
    for (bank = 0; bank < 2; bank = bank + 1) begin : g_bank
      wire bank_we_res = lane_done_valid & lane_wr_ram_pipe[PIPE-1] &
          (lane_done_addr[BANK_ADDR_W] == bank);
      wire bank_we_load = load_ram_we & (load_ram_addr[BANK_ADDR_W] == bank);
      wire bank_re = op_ram_rd & (op_ram_addr[BANK_ADDR_W] == bank);

      assign lane_bank_re[bank] = bank_re;
      assign lane_bank_we_res[bank] = bank_we_res;
      assign lane_bank_we_load[bank] = bank_we_load;

      ayb_ram_1r1w #(
          .DEPTH (BANK_DEPTH),
          .ADDR_W(BANK_ADDR_W),
          .DATA_W(CPLX_W)
      ) u_bank (
          .clk  (clk),
          .re   (bank_re),
          .raddr(op_ram_addr[BANK_ADDR_W-1:0]),
          .rdata(lane_bank_rdata[bank]),
          .we   (bank_we_res | bank_we_load),
          .waddr(bank_we_load ? load_ram_addr[BANK_ADDR_W-1:0] :
                                lane_done_addr[BANK_ADDR_W-1:0]),
          .wdata(bank_we_load ? load_ram_data : lane_result)
      );
    end
  endgenerate

  // RIGHT-HAND-SIDE STORE
  wire [CPLX_W-1:0] lane_rhs_rdata;
  wire rhs_we_res = lane_done_valid & lane_wr_rhs_pipe[PIPE-1];

  ayb_ram_1r1w #(
      .DEPTH (RHS_DEPTH),
      .ADDR_W(RHS_ADDR_W),
      .DATA_W(CPLX_W)
  ) u_rhs (
      .clk  (clk),
      .re   (op_rhs_rd),
      .raddr(op_rhs_addr),
      .rdata(lane_rhs_rdata),
      .we   (rhs_we_res | load_rhs_we),
      .waddr(load_rhs_we ? load_rhs_addr : lane_done_addr[RHS_ADDR_W-1:0]),
      .wdata(load_rhs_we ? load_rhs_data : lane_result)
  );

  // OPERAND SELECT
  wire [CPLX_W-1:0] lane_ram_word = lane_bank_rdata[lane_bank_s1];
  wire [CPLX_W-1:0] lane_acc = lane_acc_ram_s1 ? lane_ram_word :
                               lane_acc_rhs_s1 ? lane_rhs_rdata : ext_acc;
  wire [CPLX_W-1:0] lane_x = lane_x_rhs_s1 ? lane_rhs_rdata : ext_x;
  wire [CPLX_W-1:0] lane_y = lane_y_ram_s1 ? lane_ram_word : ext_y;

  ayb_fp_cmsub u_cmsub (
      .clk   (clk),
      .acc   (lane_acc),
      .x     (lane_x),
      .y     (lane_y),
      .conj_y(lane_conj_s1),
      .r     (lane_result)
  );

  assign res_valid = lane_done_valid;
  assign res_tag   = lane_tag_pipe[PIPE-1];
  assign res_data  = lane_result;

endmodule
