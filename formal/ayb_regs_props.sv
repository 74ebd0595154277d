// Formal properties of the register file's APB side and its host ports.
module ayb_regs_props (
    input wire         clk,
    input wire         rst_n,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [ 15:0] paddr,
    input wire [ 31:0] pwdata,
    input wire [  3:0] pstrb,
    input wire [  2:0] pprot,
    input wire [ 31:0] prdata,
    input wire         pready,
    input wire         pslverr,
    input wire         fetch,          // read data of a unit arrives
    input wire         reg_wb_sel,
    input wire         reg_wb_write,
    input wire [ 15:0] reg_wb_addr,
    input wire [ 31:0] reg_wb_wdata,
    input wire [  3:0] reg_wb_strb,
    input wire         wb_reg_ready,
    input wire         wb_reg_err,
    input wire [ 31:0] wb_reg_rdata,
    input wire         reg_sol_sel,
    input wire         reg_sol_write,
    input wire [ 15:0] reg_sol_addr,
    input wire [ 31:0] reg_sol_wdata,
    input wire [  3:0] reg_sol_strb,
    input wire         sol_reg_ready,
    input wire         sol_reg_err,
    input wire [ 31:0] sol_reg_rdata,
    input wire [669:0] settings        // every setting driven to the units
);

  `include "ayb_regmap.vh"

  reg f_past = 1'b0;

  always @(posedge clk) begin
    f_past <= 1'b1;
  end

  // APB4 HOST
  // Setup is followed by access, and an access holds its request until PREADY,
  // the write data only in a write. A reset of the block abandons the access in
  // flight.
  wire f_access = psel && penable;

  always @(posedge clk) begin
    assume (!penable || psel);
    if (f_past && rst_n && $past(rst_n)) begin
      if ($past(psel && !penable)) begin
        assume (psel && penable);
      end
      if ($past(psel && !penable) || $past(f_access && !pready)) begin
        assume (paddr == $past(paddr));
        assume (pwrite == $past(pwrite));
        assume (!pwrite || pwdata == $past(pwdata));
        assume (pstrb == $past(pstrb));
        assume (pprot == $past(pprot));
      end
      if ($past(f_access && !pready)) begin
        assume (f_access);
      end
      if ($past(f_access && pready)) begin
        assume (!penable);
      end
    end
  end

  // RESET
  always @(*) begin
    if (!rst_n) begin
      assert (!pready);
      assert (!pslverr);
      assert (prdata == 32'd0);
      assert (!reg_wb_sel);
      assert (!reg_sol_sel);
    end
  end

  // RESPONSE FROM FLOPS
  // PREADY is high for one cycle, never in the first access cycle, and PRDATA
  // and PSLVERR are zero outside it.
  wire f_port_sel = reg_wb_sel || reg_sol_sel;
  wire f_wb_answer = reg_wb_sel && wb_reg_ready;
  wire f_sol_answer = reg_sol_sel && sol_reg_ready;
  wire f_wb_fetch = f_wb_answer && !reg_wb_write && !wb_reg_err;
  wire f_sol_fetch = f_sol_answer && !reg_sol_write && !sol_reg_err;
  reg  f_rst_n_q = 1'b0;
  wire f_ok = f_past && rst_n && f_rst_n_q;

  always @(posedge clk) begin
    f_rst_n_q <= rst_n;
  end

  always @(*) begin
    assert (!pslverr || pready);
    assert (prdata == 32'd0 || (pready && !pwrite && !pslverr));
    assert (!(fetch && pready));
    assert (!fetch || f_access);
  end

  always @(posedge clk) begin
    if (f_ok && pready) begin
      assert ($past(f_access && !pready));
    end
    if (f_ok && $past(pready)) begin
      assert (!pready);
    end
    if (f_past && rst_n && !f_rst_n_q) begin
      assert (!pready);
    end
  end

  // PORT OPENING
  // Nothing is taken in the first cycle out of reset, so the second has no
  // response and no new setting.
  always @(*) begin
    if (rst_n && !f_rst_n_q) begin
      assert (!reg_wb_sel);
      assert (!reg_sol_sel);
    end
  end

  always @(posedge clk) begin
    if (f_ok && !$past(f_rst_n_q)) begin
      assert (!pready);
      assert (settings == $past(settings));
    end
  end

  // HOST PORTS
  // A forwarded request carries the APB request, is made only in a cycle that
  // has not been answered, and holds still until its unit answers. Its write
  // data counts only in a write.
  always @(*) begin
    assert (!(reg_wb_sel && reg_sol_sel));
    assert (!reg_wb_sel || (f_access && !pready && !fetch));
    assert (!reg_sol_sel || (f_access && !pready && !fetch));
    assert (!reg_wb_sel || (reg_wb_write == pwrite && reg_wb_addr == paddr &&
        (!pwrite || reg_wb_wdata == pwdata) && reg_wb_strb == pstrb));
    assert (!reg_sol_sel || (reg_sol_write == pwrite && reg_sol_addr == paddr &&
        (!pwrite || reg_sol_wdata == pwdata) && reg_sol_strb == pstrb));
  end

  always @(posedge clk) begin
    if (f_ok && $past(reg_wb_sel && !wb_reg_ready)) begin
      assert (reg_wb_sel);
      assert ({reg_wb_write, reg_wb_addr, reg_wb_strb} == $past(
          {reg_wb_write, reg_wb_addr, reg_wb_strb}
      ));
      assert (!reg_wb_write || reg_wb_wdata == $past(reg_wb_wdata));
    end
    if (f_ok && $past(reg_sol_sel && !sol_reg_ready)) begin
      assert (reg_sol_sel);
      assert ({reg_sol_write, reg_sol_addr, reg_sol_strb} == $past(
          {reg_sol_write, reg_sol_addr, reg_sol_strb}
      ));
      assert (!reg_sol_write || reg_sol_wdata == $past(reg_sol_wdata));
    end
    if (f_past && $past(f_wb_answer)) begin
      assert (!reg_wb_sel);
    end
    if (f_past && $past(f_sol_answer)) begin
      assert (!reg_sol_sel);
    end
  end

  // WAIT STATES
  // A local access and a unit's write or refusal complete in the cycle after
  // they are taken. A unit's read completes one cycle later with the data the
  // unit registered.
  always @(posedge clk) begin
    if (f_ok && $past(f_rst_n_q && f_access && !pready && !fetch && !f_port_sel)) begin
      assert (pready);
    end
    if (f_ok && $past((f_wb_answer || f_sol_answer) && !f_wb_fetch && !f_sol_fetch)) begin
      assert (pready);
      assert (pslverr == $past(f_wb_answer ? wb_reg_err : sol_reg_err));
    end
    if (f_ok && $past(f_wb_fetch || f_sol_fetch)) begin
      assert (fetch && !pready && !f_port_sel);
    end
    if (f_ok && $past(fetch)) begin
      assert (pready && !pslverr);
    end
    if (f_ok && $past(fetch) && $past(f_wb_fetch, 2)) begin
      assert (prdata == $past(wb_reg_rdata));
    end
    if (f_ok && $past(fetch) && $past(f_sol_fetch, 2)) begin
      assert (prdata == $past(sol_reg_rdata));
    end
  end

  // ONE WRITE EFFECT PER ACCESS
  // Settings change only at the edge that ends the cycle in which an accepted
  // local write is taken.
  always @(posedge clk) begin
    if (f_ok && settings != $past(settings)) begin
      assert ($past(f_access && pwrite && !pready && !f_port_sel));
      assert (pready && !pslverr);
    end
  end

endmodule

bind ayb_regs ayb_regs_props u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
    .pprot(pprot),
    .prdata(prdata),
    .pready(pready),
    .pslverr(pslverr),
    .fetch(apb_fetch_q),
    .reg_wb_sel(reg_wb_sel),
    .reg_wb_write(reg_wb_write),
    .reg_wb_addr(reg_wb_addr),
    .reg_wb_wdata(reg_wb_wdata),
    .reg_wb_strb(reg_wb_strb),
    .wb_reg_ready(wb_reg_ready),
    .wb_reg_err(wb_reg_err),
    .wb_reg_rdata(wb_reg_rdata),
    .reg_sol_sel(reg_sol_sel),
    .reg_sol_write(reg_sol_write),
    .reg_sol_addr(reg_sol_addr),
    .reg_sol_wdata(reg_sol_wdata),
    .reg_sol_strb(reg_sol_strb),
    .sol_reg_ready(sol_reg_ready),
    .sol_reg_err(sol_reg_err),
    .sol_reg_rdata(sol_reg_rdata),
    .settings({
      reg_cal,
      reg_align,
      reg_beam_enable,
      reg_beam_adaptive,
      reg_win_interval,
      reg_swap_offset,
      reg_loading,
      reg_run
    })
);

// Formal top: the raw reset passes through the block's synchronizer.
module ayb_regs_formal (
    input wire         clk,
    input wire         rst_n,
    input wire         psel,
    input wire         penable,
    input wire         pwrite,
    input wire [ 15:0] paddr,
    input wire [ 31:0] pwdata,
    input wire [  3:0] pstrb,
    input wire [  2:0] pprot,
    input wire         wb_reg_ready,
    input wire         wb_reg_err,
    input wire [ 31:0] wb_reg_rdata,
    input wire         sol_reg_ready,
    input wire         sol_reg_err,
    input wire [ 31:0] sol_reg_rdata,
    input wire [191:0] unit_status
);

  `include "ayb_regmap.vh"

  wire rst_sync_n;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;

  // START IN RESET
  reg f_init = 1'b1;
  reg [1:0] f_high = 2'b00;  // raw reset high at the last two edges

  always @(posedge clk) begin
    f_init <= 1'b0;
    f_high <= {f_high[0], rst_n};
  end

  always @(*) begin
    if (f_init) begin
      assume (!rst_n);
    end
  end

  // The block leaves reset in the cycle that begins at the second rising edge
  // with the raw reset high. A register read whose first access cycle is that
  // cycle is taken in the next one and completes in the one after.
  wire f_out = rst_n && f_high == 2'b11;
  reg  f_out_q = 1'b0;
  reg  f_first_read_q = 1'b0;
  reg  f_first_read_qq = 1'b0;

  always @(posedge clk) begin
    f_out_q <= f_out;
    f_first_read_q <= f_out && !f_out_q && psel && penable && !pwrite &&
        paddr[15:2] == AYB_REG_ID[15:2];
    f_first_read_qq <= f_out && f_first_read_q;
  end

  always @(*) begin
    if (!f_out) begin
      assert (!pready);
    end
    if (f_out) begin
      assert (rst_sync_n);
    end
    if (f_out && f_first_read_q) begin
      assert (!pready);
    end
    if (f_out && f_first_read_qq) begin
      assert (pready && !pslverr && prdata == AYB_ID_VALUE);
    end
  end

  ayb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  ayb_regs u_regs (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pprot             (pprot),
      .prdata            (prdata),
      .pready            (pready),
      .pslverr           (pslverr),
      .irq               (),
      .reg_cal           (),
      .reg_align         (),
      .reg_beam_enable   (),
      .reg_beam_adaptive (),
      .reg_win_interval  (),
      .reg_swap_offset   (),
      .reg_loading       (),
      .reg_run           (),
      .reg_single        (),
      .reg_abort         (),
      .reg_wb_sel        (),
      .reg_wb_write      (),
      .reg_wb_addr       (),
      .reg_wb_wdata      (),
      .reg_wb_strb       (),
      .wb_reg_ready      (wb_reg_ready),
      .wb_reg_err        (wb_reg_err),
      .wb_reg_rdata      (wb_reg_rdata),
      .reg_sol_sel       (),
      .reg_sol_write     (),
      .reg_sol_addr      (),
      .reg_sol_wdata     (),
      .reg_sol_strb      (),
      .sol_reg_ready     (sol_reg_ready),
      .sol_reg_err       (sol_reg_err),
      .sol_reg_rdata     (sol_reg_rdata),
      .ing_mismatch_s1   (unit_status[0]),
      .ing_sat_evt       (unit_status[16:1]),
      .cmb_overflow_evt  (unit_status[18:17]),
      .wb_live           (unit_status[20:19]),
      .wb_armed          (unit_status[22:21]),
      .wb_auto_pending   (unit_status[24:23]),
      .wb_shadow_busy    (unit_status[26:25]),
      .wb_swap_evt       (unit_status[28:27]),
      .wb_late_evt       (unit_status[30:29]),
      .wb_discard_evt    (unit_status[32:31]),
      .wb_arm_cancel_evt (unit_status[34:33]),
      .cov_win_end_s2    (unit_status[35]),
      .cov_win_end_index (unit_status[83:36]),
      .cov_window_active (unit_status[84]),
      .cov_readout_active(unit_status[85]),
      .cov_win_late_evt  (unit_status[86]),
      .sol_busy          (unit_status[87]),
      .sol_writing       (unit_status[88]),
      .sol_status        (unit_status[120:89]),
      .sol_cycles        (unit_status[152:121]),
      .sol_ttd_equal     (unit_status[154:153]),
      .sol_commit_busy   (unit_status[156:155]),
      .sol_done_evt      (unit_status[157]),
      .sol_fault_evt     (unit_status[158]),
      .sol_beam_fault_evt(unit_status[160:159]),
      .sol_commit_evt    (unit_status[162:161]),
      .sol_abort_done_evt(unit_status[163])
  );

endmodule
