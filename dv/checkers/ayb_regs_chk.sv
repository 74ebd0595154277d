// Host-port and APB rules of the register file, bound to ayb_regs.
module ayb_regs_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 15:0] paddr,
    input logic [  3:0] pstrb,
    input logic [  2:0] pprot,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         irq,
    input logic [511:0] reg_cal,
    input logic [ 95:0] reg_align,
    input logic [  1:0] reg_beam_enable,
    input logic [  1:0] reg_beam_adaptive,
    input logic [  9:0] reg_win_interval,
    input logic [ 14:0] reg_swap_offset,
    input logic [ 31:0] reg_loading,
    input logic         reg_run,
    input logic         reg_single,
    input logic         reg_abort,
    input logic         reg_wb_sel,
    input logic         reg_wb_write,
    input logic [ 15:0] reg_wb_addr,
    input logic [ 31:0] reg_wb_wdata,
    input logic [  3:0] reg_wb_strb,
    input logic         wb_reg_ready,
    input logic         wb_reg_err,
    input logic         reg_sol_sel,
    input logic         reg_sol_write,
    input logic [ 15:0] reg_sol_addr,
    input logic [ 31:0] reg_sol_wdata,
    input logic [  3:0] reg_sol_strb,
    input logic         sol_reg_ready,
    input logic         sol_reg_err
);

  `include "ayb_params.vh"
  `include "ayb_regmap.vh"

  // ACCESS CLASSES
  logic access;
  logic done;
  logic open_q;
  logic opened_q;
  logic first_access;
  logic local_first;
  logic local_write_q;
  logic local_write;
  logic [15:0] word_addr;
  logic elem_write;
  logic cal_write;
  logic align_write;
  logic beam_write;
  logic engine_write;
  logic [52:0] wb_request;
  logic [52:0] sol_request;

  assign access = psel && penable;
  assign done   = access && pready;

  // A local write is taken in the cycle before it completes, with no unit
  // selected. Reads are the only accesses that wait for unit data. The port
  // opens in the second cycle out of reset, so an access in the first one
  // counts as new there.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      opened_q <= 1'b0;
      local_write_q <= 1'b0;
    end else begin
      open_q <= access && !pready && opened_q;
      opened_q <= 1'b1;
      local_write_q <= access && !pready && pwrite && !reg_wb_sel && !reg_sol_sel;
    end
  end

  assign first_access = access && !open_q && opened_q;
  assign local_first = first_access && !reg_wb_sel && !reg_sol_sel;
  assign local_write = done && pwrite && !pslverr && local_write_q;
  assign word_addr = {paddr[15:2], 2'b00};
  assign elem_write = local_write && word_addr >= AYB_REG_ELEM_BASE &&
      word_addr < AYB_REG_ELEM_BASE + 16'(AYB_ELEM_STRIDE * AYB_NUM_ELEM);
  assign cal_write = elem_write && word_addr[2] == AYB_ELEM_CAL[2];
  assign align_write = elem_write && word_addr[2] == AYB_ELEM_ALIGN[2];
  assign beam_write = local_write &&
      (word_addr == AYB_REG_BEAM_BASE + AYB_BEAM_CTRL ||
       word_addr == 16'(AYB_REG_BEAM_BASE * 2) + AYB_BEAM_CTRL);
  assign engine_write = local_write && word_addr == AYB_REG_ENGINE_CTRL;
  assign wb_request = {reg_wb_write, reg_wb_addr, reg_wb_write ? reg_wb_wdata : 32'h0, reg_wb_strb};
  assign sol_request = {
    reg_sol_write, reg_sol_addr, reg_sol_write ? reg_sol_wdata : 32'h0, reg_sol_strb
  };

  // A setting changes only at the edge that ends the cycle in which an accepted
  // write is taken, so it is new in the completing cycle.
  property p_set_by(logic changed, logic write);
    @(posedge clk) disable iff (!rst_n) changed |-> write;
  endproperty

  // A host port holds its request until the unit answers, the write data only
  // in a write, because a read's PWDATA may change.
  property p_held(logic sel, logic ready, logic [52:0] request);
    @(posedge clk) disable iff (!rst_n) sel && !ready |=> sel && $stable(
        request
    );
  endproperty

  // RESET
  // Checked from the second clock in reset: with random power-up state the
  // reset may start low without an edge, so the flops clear at the first clock.
  a_pready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rst_n |-> !pready);
  a_irq_in_reset :
  assert property (@(posedge clk) !rst_n |=> !rst_n |-> !irq);
  a_no_port_sel_in_reset :
  assert property (@(posedge clk) !rst_n |-> !reg_wb_sel && !reg_sol_sel);

  // APB RESPONSE
  a_no_ready_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) first_access |-> !pready);
  a_port_closed_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) !opened_q |-> !pready ##1 !pready);
  a_no_port_sel_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) !opened_q |-> !reg_wb_sel && !reg_sol_sel);
  a_ready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> access);
  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready);
  a_local_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) local_first |=> pready);
  a_rdata_only_on_read :
  assert property (@(posedge clk) disable iff (!rst_n) prdata != '0 |-> done && !pwrite);
  a_slverr_only_on_done :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> done);
  a_refused_read_zero :
  assert property (@(posedge clk) disable iff (!rst_n) done && !pwrite && pslverr |-> prdata == '0);
  a_unprivileged_write_refused :
  assert property (@(posedge clk) disable iff (!rst_n) done && pwrite && !pprot[0] |-> pslverr);

  // HOST PORTS
  a_wb_sel_in_access :
  assert property (@(posedge clk) reg_wb_sel |-> access && rst_n);
  a_sol_sel_in_access :
  assert property (@(posedge clk) reg_sol_sel |-> access && rst_n);
  a_one_port :
  assert property (@(posedge clk) !(reg_wb_sel && reg_sol_sel));
  a_port_write_privileged :
  assert property (@(posedge clk) (reg_wb_sel || reg_sol_sel) && pwrite |-> pprot[0]);
  a_wb_sel_unanswered :
  assert property (@(posedge clk) reg_wb_sel |-> !pready);
  a_sol_sel_unanswered :
  assert property (@(posedge clk) reg_sol_sel |-> !pready);
  a_wb_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wb_sel && wb_reg_ready && (reg_wb_write || wb_reg_err) |=> pready && pslverr == $past(
      wb_reg_err
  ));
  a_sol_write_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_sol_sel && sol_reg_ready && (reg_sol_write || sol_reg_err) |=> pready && pslverr == $past(
      sol_reg_err
  ));
  a_wb_read_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wb_sel && wb_reg_ready && !reg_wb_write && !wb_reg_err |=> !pready ##1 pready && !pslverr);
  a_sol_read_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_sol_sel && sol_reg_ready && !reg_sol_write && !sol_reg_err |=> !pready ##1 pready && !pslverr);
  a_wb_sel_held :
  assert property (p_held(reg_wb_sel, wb_reg_ready, wb_request));
  a_sol_sel_held :
  assert property (p_held(reg_sol_sel, sol_reg_ready, sol_request));

  // WRITE EFFECTS
  a_cal_on_write :
  assert property (p_set_by(!$stable(reg_cal), cal_write));
  a_align_on_write :
  assert property (p_set_by(!$stable(reg_align), align_write));
  a_beam_ctrl_on_write :
  assert property (p_set_by(!$stable({reg_beam_enable, reg_beam_adaptive}), beam_write));
  a_win_interval_on_write :
  assert property (p_set_by(
      !$stable(reg_win_interval), local_write && word_addr == AYB_REG_WIN_INTERVAL
  ));
  a_swap_offset_on_write :
  assert property (p_set_by(
      !$stable(reg_swap_offset), local_write && word_addr == AYB_REG_SWAP_OFFSET
  ));
  a_loading_on_write :
  assert property (p_set_by(!$stable(reg_loading), local_write && word_addr == AYB_REG_LOADING));
  a_run_on_write :
  assert property (p_set_by(!$stable(reg_run), engine_write));
  a_pulse_on_write :
  assert property (p_set_by(reg_single || reg_abort, engine_write));
  a_command_full_strobe :
  assert property (p_set_by(reg_single || reg_abort || !$stable(reg_run), pstrb == 4'hF));
  a_abort_on_run_clear :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(reg_run) |-> reg_abort);
  a_win_interval_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reg_win_interval) >= AYB_WIN_INTERVAL_MIN);
  a_swap_offset_range :
  assert property (@(posedge clk) disable iff (!rst_n) int'(reg_swap_offset) <= AYB_SWAP_OFFSET_MAX);

  // COVERAGE
  c_port_wait_wb :
  cover property (@(posedge clk) disable iff (!rst_n) reg_wb_sel && !wb_reg_ready);
  c_port_wait_sol :
  cover property (@(posedge clk) disable iff (!rst_n) reg_sol_sel && !sol_reg_ready);
  c_local_error :
  cover property (@(posedge clk) disable iff (!rst_n) local_first ##1 pslverr);
  c_run_cleared :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(reg_run));

endmodule

bind ayb_regs ayb_regs_chk u_regs_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .psel             (psel),
    .penable          (penable),
    .pwrite           (pwrite),
    .paddr            (paddr),
    .pstrb            (pstrb),
    .pprot            (pprot),
    .prdata           (prdata),
    .pready           (pready),
    .pslverr          (pslverr),
    .irq              (irq),
    .reg_cal          (reg_cal),
    .reg_align        (reg_align),
    .reg_beam_enable  (reg_beam_enable),
    .reg_beam_adaptive(reg_beam_adaptive),
    .reg_win_interval (reg_win_interval),
    .reg_swap_offset  (reg_swap_offset),
    .reg_loading      (reg_loading),
    .reg_run          (reg_run),
    .reg_single       (reg_single),
    .reg_abort        (reg_abort),
    .reg_wb_sel       (reg_wb_sel),
    .reg_wb_write     (reg_wb_write),
    .reg_wb_addr      (reg_wb_addr),
    .reg_wb_wdata     (reg_wb_wdata),
    .reg_wb_strb      (reg_wb_strb),
    .wb_reg_ready     (wb_reg_ready),
    .wb_reg_err       (wb_reg_err),
    .reg_sol_sel      (reg_sol_sel),
    .reg_sol_write    (reg_sol_write),
    .reg_sol_addr     (reg_sol_addr),
    .reg_sol_wdata    (reg_sol_wdata),
    .reg_sol_strb     (reg_sol_strb),
    .sol_reg_ready    (sol_reg_ready),
    .sol_reg_err      (sol_reg_err)
);
