// Two-beam space-time LCMV receive beamformer for one 16-element tile.
module ayb_top (
    input  wire          clk,
    input  wire          rst_n,
    // ELEMENT LANES
    input  wire [  15:0] elem_valid,
    input  wire [1023:0] elem_data,
    // BEAM OUTPUTS
    output wire          beam0_tvalid,
    output wire [  63:0] beam0_tdata,
    output wire [   3:0] beam0_tuser,
    output wire          beam1_tvalid,
    output wire [  63:0] beam1_tdata,
    output wire [   3:0] beam1_tuser,
    // APB4
    input  wire          psel,
    input  wire          penable,
    input  wire          pwrite,
    input  wire [  15:0] paddr,
    input  wire [  31:0] pwdata,
    input  wire [   3:0] pstrb,
    input  wire [   2:0] pprot,
    output wire [  31:0] prdata,
    output wire          pready,
    output wire          pslverr,
    output wire          irq
);

  // RESET
  wire          rst_sync_n;

  // REGISTER SETTINGS
  wire [ 511:0] reg_cal;
  wire [  95:0] reg_align;
  wire [   1:0] reg_beam_enable;
  wire [   1:0] reg_beam_adaptive;
  wire [   9:0] reg_win_interval;
  wire [  14:0] reg_swap_offset;
  wire [  31:0] reg_loading;
  wire          reg_run;
  wire          reg_single;
  wire          reg_abort;

  // HOST PORTS
  wire          reg_wb_sel;
  wire          reg_wb_write;
  wire [  15:0] reg_wb_addr;
  wire [  31:0] reg_wb_wdata;
  wire [   3:0] reg_wb_strb;
  wire          wb_reg_ready;
  wire          wb_reg_err;
  wire [  31:0] wb_reg_rdata;
  wire          reg_sol_sel;
  wire          reg_sol_write;
  wire [  15:0] reg_sol_addr;
  wire [  31:0] reg_sol_wdata;
  wire [   3:0] reg_sol_strb;
  wire          sol_reg_ready;
  wire          sol_reg_err;
  wire [  31:0] sol_reg_rdata;

  // INGEST
  wire          ing_beat_valid_s1;
  wire          ing_mismatch_s1;
  wire [  15:0] ing_sat_evt;
  wire          ing_valid_s5;
  wire [1023:0] ing_data_s5;

  // PRE-STEERING
  wire          pst_valid_s6;
  wire [   1:0] pst_bvalid_s6;
  wire [   3:0] pst_tag_s6;
  wire [8191:0] pst_win_s6;
  wire [2047:0] pst_cov_win_s6;

  // WEIGHT BANK
  wire [  47:0] wb_count;
  wire [   3:0] wb_tag_s5;
  wire [   1:0] wb_bvalid_s5;
  wire [ 255:0] wb_ttd;
  wire [8191:0] wb_weights;
  wire [  47:0] wb_scale;
  wire [   1:0] wb_sol_hold;
  wire [   1:0] wb_live;
  wire [   1:0] wb_armed;
  wire [   1:0] wb_auto_pending;
  wire [   1:0] wb_shadow_busy;
  wire [   1:0] wb_swap_evt;
  wire [   1:0] wb_late_evt;
  wire [   1:0] wb_discard_evt;
  wire [   1:0] wb_arm_cancel_evt;

  // COMBINER
  wire [   1:0] cmb_overflow_evt;

  // COVARIANCE
  wire          cov_win_start;
  wire          cov_win_end_s2;
  wire [  47:0] cov_win_end_index;
  wire          cov_win_ready;
  wire          cov_window_active;
  wire          cov_readout_active;
  wire          cov_win_late_evt;
  wire          cov_rd_valid;
  wire [3167:0] cov_rd_data;

  // SOLVER
  wire          sol_cov_rd_en;
  wire [   5:0] sol_cov_rd_row;
  wire          sol_cov_release;
  wire          sol_wb_we;
  wire          sol_wb_beam;
  wire          sol_wb_meta;
  wire [   5:0] sol_wb_addr;
  wire [  31:0] sol_wb_wdata;
  wire [  63:0] sol_wb_ttd;
  wire [   1:0] sol_wb_done;
  wire          sol_busy;
  wire          sol_writing;
  wire [  31:0] sol_status;
  wire [  31:0] sol_cycles;
  wire [   1:0] sol_ttd_equal;
  wire [   1:0] sol_commit_busy;
  wire          sol_done_evt;
  wire          sol_fault_evt;
  wire [   1:0] sol_beam_fault_evt;
  wire [   1:0] sol_commit_evt;
  wire          sol_abort_done_evt;

  ayb_rst_sync u_rst_sync (
      .clk       (clk),
      .rst_n     (rst_n),
      .rst_sync_n(rst_sync_n)
  );

  ayb_ingest u_ingest (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .elem_valid       (elem_valid),
      .elem_data        (elem_data),
      .reg_cal          (reg_cal),
      .reg_align        (reg_align),
      .ing_beat_valid_s1(ing_beat_valid_s1),
      .ing_mismatch_s1  (ing_mismatch_s1),
      .ing_sat_evt      (ing_sat_evt),
      .ing_valid_s5     (ing_valid_s5),
      .ing_data_s5      (ing_data_s5)
  );

  ayb_presteer u_presteer (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .ing_valid_s5  (ing_valid_s5),
      .ing_data_s5   (ing_data_s5),
      .wb_tag_s5     (wb_tag_s5),
      .wb_bvalid_s5  (wb_bvalid_s5),
      .wb_ttd        (wb_ttd),
      .pst_valid_s6  (pst_valid_s6),
      .pst_bvalid_s6 (pst_bvalid_s6),
      .pst_tag_s6    (pst_tag_s6),
      .pst_win_s6    (pst_win_s6),
      .pst_cov_win_s6(pst_cov_win_s6)
  );

  ayb_combiner u_combiner (
      .clk             (clk),
      .rst_n           (rst_sync_n),
      .pst_bvalid_s6   (pst_bvalid_s6),
      .pst_tag_s6      (pst_tag_s6),
      .pst_win_s6      (pst_win_s6),
      .wb_weights      (wb_weights),
      .wb_scale        (wb_scale),
      .beam0_tvalid    (beam0_tvalid),
      .beam0_tdata     (beam0_tdata),
      .beam0_tuser     (beam0_tuser),
      .beam1_tvalid    (beam1_tvalid),
      .beam1_tdata     (beam1_tdata),
      .beam1_tuser     (beam1_tuser),
      .cmb_overflow_evt(cmb_overflow_evt)
  );

  ayb_wbank u_wbank (
      .clk              (clk),
      .rst_n            (rst_sync_n),
      .ing_beat_valid_s1(ing_beat_valid_s1),
      .reg_beam_enable  (reg_beam_enable),
      .reg_beam_adaptive(reg_beam_adaptive),
      .reg_swap_offset  (reg_swap_offset),
      .reg_abort        (reg_abort),
      .reg_wb_sel       (reg_wb_sel),
      .reg_wb_write     (reg_wb_write),
      .reg_wb_addr      (reg_wb_addr),
      .reg_wb_wdata     (reg_wb_wdata),
      .reg_wb_strb      (reg_wb_strb),
      .wb_reg_ready     (wb_reg_ready),
      .wb_reg_err       (wb_reg_err),
      .wb_reg_rdata     (wb_reg_rdata),
      .cov_win_end_s2   (cov_win_end_s2),
      .sol_wb_we        (sol_wb_we),
      .sol_wb_beam      (sol_wb_beam),
      .sol_wb_meta      (sol_wb_meta),
      .sol_wb_addr      (sol_wb_addr),
      .sol_wb_wdata     (sol_wb_wdata),
      .sol_wb_ttd       (sol_wb_ttd),
      .sol_wb_done      (sol_wb_done),
      .wb_sol_hold      (wb_sol_hold),
      .wb_count         (wb_count),
      .wb_tag_s5        (wb_tag_s5),
      .wb_bvalid_s5     (wb_bvalid_s5),
      .wb_ttd           (wb_ttd),
      .wb_weights       (wb_weights),
      .wb_scale         (wb_scale),
      .wb_live          (wb_live),
      .wb_armed         (wb_armed),
      .wb_auto_pending  (wb_auto_pending),
      .wb_shadow_busy   (wb_shadow_busy),
      .wb_swap_evt      (wb_swap_evt),
      .wb_late_evt      (wb_late_evt),
      .wb_discard_evt   (wb_discard_evt),
      .wb_arm_cancel_evt(wb_arm_cancel_evt)
  );

  ayb_cov u_cov (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .ing_beat_valid_s1 (ing_beat_valid_s1),
      .wb_count          (wb_count),
      .pst_valid_s6      (pst_valid_s6),
      .pst_cov_win_s6    (pst_cov_win_s6),
      .reg_run           (reg_run),
      .reg_single        (reg_single),
      .reg_abort         (reg_abort),
      .reg_win_interval  (reg_win_interval),
      .sol_cov_rd_en     (sol_cov_rd_en),
      .sol_cov_rd_row    (sol_cov_rd_row),
      .sol_cov_release   (sol_cov_release),
      .cov_rd_valid      (cov_rd_valid),
      .cov_rd_data       (cov_rd_data),
      .cov_win_start     (cov_win_start),
      .cov_win_end_s2    (cov_win_end_s2),
      .cov_win_end_index (cov_win_end_index),
      .cov_win_ready     (cov_win_ready),
      .cov_window_active (cov_window_active),
      .cov_readout_active(cov_readout_active),
      .cov_win_late_evt  (cov_win_late_evt)
  );

  ayb_solver u_solver (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .reg_run           (reg_run),
      .reg_abort         (reg_abort),
      .reg_loading       (reg_loading),
      .reg_beam_adaptive (reg_beam_adaptive),
      .reg_sol_sel       (reg_sol_sel),
      .reg_sol_write     (reg_sol_write),
      .reg_sol_addr      (reg_sol_addr),
      .reg_sol_wdata     (reg_sol_wdata),
      .reg_sol_strb      (reg_sol_strb),
      .sol_reg_ready     (sol_reg_ready),
      .sol_reg_err       (sol_reg_err),
      .sol_reg_rdata     (sol_reg_rdata),
      .cov_win_start     (cov_win_start),
      .cov_win_end_s2    (cov_win_end_s2),
      .cov_win_ready     (cov_win_ready),
      .cov_window_active (cov_window_active),
      .cov_rd_valid      (cov_rd_valid),
      .cov_rd_data       (cov_rd_data),
      .sol_cov_rd_en     (sol_cov_rd_en),
      .sol_cov_rd_row    (sol_cov_rd_row),
      .sol_cov_release   (sol_cov_release),
      .wb_sol_hold       (wb_sol_hold),
      .sol_wb_we         (sol_wb_we),
      .sol_wb_beam       (sol_wb_beam),
      .sol_wb_meta       (sol_wb_meta),
      .sol_wb_addr       (sol_wb_addr),
      .sol_wb_wdata      (sol_wb_wdata),
      .sol_wb_ttd        (sol_wb_ttd),
      .sol_wb_done       (sol_wb_done),
      .sol_busy          (sol_busy),
      .sol_writing       (sol_writing),
      .sol_status        (sol_status),
      .sol_cycles        (sol_cycles),
      .sol_ttd_equal     (sol_ttd_equal),
      .sol_commit_busy   (sol_commit_busy),
      .sol_done_evt      (sol_done_evt),
      .sol_fault_evt     (sol_fault_evt),
      .sol_beam_fault_evt(sol_beam_fault_evt),
      .sol_commit_evt    (sol_commit_evt),
      .sol_abort_done_evt(sol_abort_done_evt)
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
      .irq               (irq),
      .reg_cal           (reg_cal),
      .reg_align         (reg_align),
      .reg_beam_enable   (reg_beam_enable),
      .reg_beam_adaptive (reg_beam_adaptive),
      .reg_win_interval  (reg_win_interval),
      .reg_swap_offset   (reg_swap_offset),
      .reg_loading       (reg_loading),
      .reg_run           (reg_run),
      .reg_single        (reg_single),
      .reg_abort         (reg_abort),
      .reg_wb_sel        (reg_wb_sel),
      .reg_wb_write      (reg_wb_write),
      .reg_wb_addr       (reg_wb_addr),
      .reg_wb_wdata      (reg_wb_wdata),
      .reg_wb_strb       (reg_wb_strb),
      .wb_reg_ready      (wb_reg_ready),
      .wb_reg_err        (wb_reg_err),
      .wb_reg_rdata      (wb_reg_rdata),
      .reg_sol_sel       (reg_sol_sel),
      .reg_sol_write     (reg_sol_write),
      .reg_sol_addr      (reg_sol_addr),
      .reg_sol_wdata     (reg_sol_wdata),
      .reg_sol_strb      (reg_sol_strb),
      .sol_reg_ready     (sol_reg_ready),
      .sol_reg_err       (sol_reg_err),
      .sol_reg_rdata     (sol_reg_rdata),
      .ing_mismatch_s1   (ing_mismatch_s1),
      .ing_sat_evt       (ing_sat_evt),
      .cmb_overflow_evt  (cmb_overflow_evt),
      .wb_live           (wb_live),
      .wb_armed          (wb_armed),
      .wb_auto_pending   (wb_auto_pending),
      .wb_shadow_busy    (wb_shadow_busy),
      .wb_swap_evt       (wb_swap_evt),
      .wb_late_evt       (wb_late_evt),
      .wb_discard_evt    (wb_discard_evt),
      .wb_arm_cancel_evt (wb_arm_cancel_evt),
      .cov_win_end_s2    (cov_win_end_s2),
      .cov_win_end_index (cov_win_end_index),
      .cov_window_active (cov_window_active),
      .cov_readout_active(cov_readout_active),
      .cov_win_late_evt  (cov_win_late_evt),
      .sol_busy          (sol_busy),
      .sol_writing       (sol_writing),
      .sol_status        (sol_status),
      .sol_cycles        (sol_cycles),
      .sol_ttd_equal     (sol_ttd_equal),
      .sol_commit_busy   (sol_commit_busy),
      .sol_done_evt      (sol_done_evt),
      .sol_fault_evt     (sol_fault_evt),
      .sol_beam_fault_evt(sol_beam_fault_evt),
      .sol_commit_evt    (sol_commit_evt),
      .sol_abort_done_evt(sol_abort_done_evt)
  );

endmodule
