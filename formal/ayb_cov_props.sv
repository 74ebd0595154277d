// Formal properties of the covariance estimator's hand-over to the solver.
module ayb_cov_props (
    input wire        clk,
    input wire        rst_n,
    input wire        ing_beat_valid_s1,
    input wire        pst_valid_s6,
    input wire        reg_abort,
    input wire        sol_cov_rd_en,
    input wire [ 5:0] sol_cov_rd_row,
    input wire        sol_cov_release,
    input wire        cov_rd_valid,
    input wire        cov_win_start,
    input wire        cov_win_ready,
    input wire        cov_ram_ce,
    input wire        cov_ram_we,
    input wire [ 5:0] cov_ram_addr,
    input wire        cov_pass_rd_p2,
    input wire [ 4:0] cov_snap_line,
    input wire        cov_pass_req_q,
    input wire [ 5:0] cov_valid_line,     // p0 to p5
    input wire [ 5:0] cov_last_line,      // p0 to p5
    input wire        cov_pass_last_q,
    input wire [39:0] cov_index_line,
    input wire [15:0] win_beat,
    input wire        win_active,
    input wire        win_hold
);

  // RESET
  // Reset is asserted in the first cycle and free after that. A check over two
  // cycles also needs the earlier cycle out of reset (f_past).
  reg f_init = 1'b1;
  reg f_past = 1'b0;

  always @(posedge clk) begin
    f_init <= 1'b0;
    f_past <= rst_n;
  end

  always @(*) begin
    if (f_init) begin
      assume (!rst_n);
    end
  end

  // ENVIRONMENT
  // Pre-steering delivers the beat that was in s1 five cycles earlier.
  reg [4:0] f_valid_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_valid_line <= 5'd0;
    end else begin
      f_valid_line <= {f_valid_line[3:0], ing_beat_valid_s1};
    end
  end

  always @(*) begin
    assume (pst_valid_s6 == f_valid_line[4]);
  end

  // NO WRITE-BACK BEFORE RELEASE
  always @(*) begin
    if (rst_n && cov_win_ready) begin
      assert (!cov_ram_we);
      assert (!cov_pass_rd_p2);
    end
  end

  always @(posedge clk) begin
    if (rst_n && f_past && cov_win_start) begin
      assert (!$past(cov_win_ready));
    end
  end

  // ONE ANSWER PER ROW REQUEST
  // A request while the sums are handed over reads its row in the next cycle
  // and is answered in the one after. Nothing else is answered, and a reset
  // drops the requests in flight.
  reg [1:0] f_answer_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_answer_line <= 2'b00;
    end else begin
      f_answer_line <= {f_answer_line[0], sol_cov_rd_en && cov_win_ready};
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      assert (cov_rd_valid == f_answer_line[1]);
    end
    if (rst_n && f_past && $past(sol_cov_rd_en && cov_win_ready)) begin
      assert (cov_ram_ce && !cov_ram_we && cov_ram_addr == $past(sol_cov_rd_row));
    end
  end

  // INDUCTION HELPERS
  // The last pair of a window is in flight only after its end beat, and while
  // the sums are handed over no window runs and the pass pipeline is empty.
  integer stage;

  always @(*) begin
    if (rst_n) begin
      assert (!(win_active && win_hold));
      assert (!win_active || win_beat <= 16'd16320);
      assert ((cov_valid_line & cov_last_line & {6{!win_hold}}) == 6'd0);
      assert (!(cov_pass_req_q && cov_pass_last_q && !win_hold));
      for (stage = 0; stage < 5; stage = stage + 1) begin
        assert (!(cov_snap_line[stage] && cov_index_line[8*stage+:8] == 8'hFF && !win_hold));
        assert (!(cov_snap_line[stage] && cov_index_line[8*stage+:8] != 8'hFF && win_hold));
      end
      assert (!(cov_pass_req_q && !cov_pass_last_q && |(cov_valid_line & cov_last_line)));
      for (stage = 1; stage < 6; stage = stage + 1) begin
        assert (!(cov_valid_line[stage] && cov_last_line[stage] &&
            |(cov_valid_line & ~cov_last_line & ((6'd1 << stage) - 6'd1))));
      end
    end
    if (rst_n && cov_win_ready) begin
      assert (win_hold);
      assert (!win_active);
      assert (cov_snap_line == 5'd0);
      assert (!cov_pass_req_q);
      assert (cov_valid_line == 6'd0);
    end
  end

endmodule

bind ayb_cov ayb_cov_props u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .ing_beat_valid_s1(ing_beat_valid_s1),
    .pst_valid_s6(pst_valid_s6),
    .reg_abort(reg_abort),
    .sol_cov_rd_en(sol_cov_rd_en),
    .sol_cov_rd_row(sol_cov_rd_row),
    .sol_cov_release(sol_cov_release),
    .cov_rd_valid(cov_rd_valid),
    .cov_win_start(cov_win_start),
    .cov_win_ready(cov_win_ready),
    .cov_ram_ce(cov_ram_ce),
    .cov_ram_we(cov_ram_we),
    .cov_ram_addr(cov_ram_addr),
    .cov_pass_rd_p2(cov_pass_rd_p2),
    .cov_snap_line(cov_snap_line),
    .cov_pass_req_q(cov_pass_req_q),
    .cov_valid_line({
      cov_valid_p5, cov_valid_p4, cov_valid_p3, cov_valid_p2, cov_valid_p1, cov_valid_p0
    }),
    .cov_last_line({cov_last_p5, cov_last_p4, cov_last_p3, cov_last_p2, cov_last_p1, cov_last_p0}),
    .cov_pass_last_q(cov_pass_last_q),
    .cov_index_line(cov_index_line),
    .win_beat(u_win.cov_beat_q),
    .win_active(u_win.cov_active_q),
    .win_hold(u_win.cov_hold_q)
);

// Formal top: sums and snapshot data are left open, so the datapath drops out.
module ayb_cov_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        ing_beat_valid_s1,
    input wire [47:0] wb_count,
    input wire        pst_valid_s6,
    input wire        reg_run,
    input wire        reg_single,
    input wire        reg_abort,
    input wire [ 9:0] reg_win_interval,
    input wire        sol_cov_rd_en,
    input wire [ 5:0] sol_cov_rd_row,
    input wire        sol_cov_release
);

  ayb_cov u_cov (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_beat_valid_s1 (ing_beat_valid_s1),
      .wb_count          (wb_count),
      .pst_valid_s6      (pst_valid_s6),
      .pst_cov_win_s6    (2048'd0),
      .reg_run           (reg_run),
      .reg_single        (reg_single),
      .reg_abort         (reg_abort),
      .reg_win_interval  (reg_win_interval),
      .sol_cov_rd_en     (sol_cov_rd_en),
      .sol_cov_rd_row    (sol_cov_rd_row),
      .sol_cov_release   (sol_cov_release),
      .cov_rd_valid      (),
      .cov_rd_data       (),
      .cov_win_start     (),
      .cov_win_end_s2    (),
      .cov_win_end_index (),
      .cov_win_ready     (),
      .cov_window_active (),
      .cov_readout_active(),
      .cov_win_late_evt  ()
  );

endmodule
