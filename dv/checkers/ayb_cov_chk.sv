module ayb_cov_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       reg_abort,
    input logic       pst_valid_s6,
    input logic       sol_cov_rd_en,
    input logic       sol_cov_release,
    input logic       cov_rd_valid,
    input logic       cov_win_start,
    input logic       cov_win_end_s2,
    input logic       cov_win_ready,
    input logic       cov_win_late_evt,
    input logic [4:0] cov_snap_line,
    input logic       cov_take_b_s6,
    input logic       cov_pass_req_q,
    input logic       cov_pass_load,
    input logic       cov_valid_p0,
    input logic [6:0] cov_phase_p0,
    input logic       cov_slot_wr_q,
    input logic       cov_pass_rd_p2,
    input logic       cov_valid_p5,
    input logic [1:0] cov_ro_line,
    input logic       cov_ram_ce,
    input logic       cov_ram_we,
    input logic [5:0] cov_ram_addr
);

  // SNAPSHOT CAPTURE
  a_snap_beat_valid :
  assert property (@(posedge clk) disable iff (!rst_n) cov_snap_line[4] |-> pst_valid_s6);

  // A second snapshot may only arrive once the previous pair has been loaded.
  a_no_pair_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) cov_take_b_s6 |-> !cov_pass_req_q);

  a_rotation_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      cov_pass_load && cov_valid_p0 |-> cov_phase_p0 == 7'd127);

  // ONE-PORT RAM
  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {cov_valid_p5, cov_pass_rd_p2, cov_ro_line[0]}
  ));

  a_ce_matches_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      cov_ram_ce == (cov_valid_p5 || cov_pass_rd_p2 || cov_ro_line[0]));

  a_we_only_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) cov_ram_we == cov_valid_p5);

  a_read_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cov_pass_rd_p2 |-> !cov_slot_wr_q);

  a_write_slot :
  assert property (@(posedge clk) disable iff (!rst_n) cov_ram_we |-> cov_slot_wr_q);

  // Every write-back goes to the word read three clocks before.
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) cov_ram_we |-> $past(
      cov_pass_rd_p2, 3
  ) && $past(
      cov_ram_addr, 3
  ) == cov_ram_addr);

  a_read_written_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      cov_pass_rd_p2 && !reg_abort ##1 !reg_abort ##1 !reg_abort |=>
      cov_ram_we && cov_ram_addr == $past(
      cov_ram_addr, 3
  ));

  // HAND-OVER
  logic chk_wait_release;  // sums handed over, release not yet seen

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_wait_release <= 1'b0;
    end else if (reg_abort || sol_cov_release) begin
      chk_wait_release <= 1'b0;
    end else if (cov_win_ready) begin
      chk_wait_release <= 1'b1;
    end
  end

  a_read_only_when_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sol_cov_rd_en |-> cov_win_ready);

  a_rd_valid_requested :
  assert property (@(posedge clk) disable iff (!rst_n) cov_rd_valid |-> $past(
      sol_cov_rd_en && cov_win_ready, 2
  ));

  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      sol_cov_rd_en && cov_win_ready |-> ##2 cov_rd_valid);

  a_no_pass_while_handed_over :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_wait_release |-> !cov_ram_we && !cov_pass_rd_p2);

  // The sums are handed over exactly HANDOVER clocks after the window-end pulse.
  localparam int HANDOVER = 140;
  logic       chk_end_open;  // window ended, hand-over not yet due
  logic [7:0] chk_since_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_end_open  <= 1'b0;
      chk_since_end <= 8'd0;
    end else if (reg_abort) begin
      chk_end_open <= 1'b0;
    end else if (cov_win_end_s2) begin
      chk_end_open  <= 1'b1;
      chk_since_end <= 8'd1;
    end else if (chk_end_open) begin
      chk_end_open  <= chk_since_end != 8'(HANDOVER);
      chk_since_end <= chk_since_end + 8'd1;
    end
  end

  a_handover_fixed :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      cov_win_ready
  ) |-> chk_end_open && chk_since_end == 8'(HANDOVER));

  a_handover_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_end_open && chk_since_end == 8'(HANDOVER) |-> cov_win_ready);

  a_no_start_before_release :
  assert property (@(posedge clk) disable iff (!rst_n) cov_win_start |-> !$past(cov_win_ready));

  // EVENTS
  a_late_with_start :
  assert property (@(posedge clk) disable iff (!rst_n) cov_win_late_evt |-> cov_win_start);

  a_start_not_end :
  assert property (@(posedge clk) disable iff (!rst_n) !(cov_win_start && cov_win_end_s2));

endmodule

bind ayb_cov ayb_cov_chk u_cov_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .reg_abort       (reg_abort),
    .pst_valid_s6    (pst_valid_s6),
    .sol_cov_rd_en   (sol_cov_rd_en),
    .sol_cov_release (sol_cov_release),
    .cov_rd_valid    (cov_rd_valid),
    .cov_win_start   (cov_win_start),
    .cov_win_end_s2  (cov_win_end_s2),
    .cov_win_ready   (cov_win_ready),
    .cov_win_late_evt(cov_win_late_evt),
    .cov_snap_line   (cov_snap_line),
    .cov_take_b_s6   (cov_take_b_s6),
    .cov_pass_req_q  (cov_pass_req_q),
    .cov_pass_load   (cov_pass_load),
    .cov_valid_p0    (cov_valid_p0),
    .cov_phase_p0    (cov_phase_p0),
    .cov_slot_wr_q   (cov_slot_wr_q),
    .cov_pass_rd_p2  (cov_pass_rd_p2),
    .cov_valid_p5    (cov_valid_p5),
    .cov_ro_line     (cov_ro_line),
    .cov_ram_ce      (cov_ram_ce),
    .cov_ram_we      (cov_ram_we),
    .cov_ram_addr    (cov_ram_addr)
);
