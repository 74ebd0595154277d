// Adaptive weight solver: covariance to float, shared factorization, per-beam constraint solve and bank write.
module ayb_solver (
    input  wire          clk,
    input  wire          rst_n,
    // SETTINGS
    input  wire          reg_run,
    input  wire          reg_abort,
    input  wire [  31:0] reg_loading,
    input  wire [   1:0] reg_beam_adaptive,
    // HOST PORT
    input  wire          reg_sol_sel,
    input  wire          reg_sol_write,
    input  wire [  15:0] reg_sol_addr,
    input  wire [  31:0] reg_sol_wdata,
    input  wire [   3:0] reg_sol_strb,
    output wire          sol_reg_ready,
    output wire          sol_reg_err,
    output wire [  31:0] sol_reg_rdata,
    // COVARIANCE
    input  wire          cov_win_start,
    input  wire          cov_win_end_s2,
    input  wire          cov_win_ready,
    input  wire          cov_window_active,
    input  wire          cov_rd_valid,
    input  wire [3167:0] cov_rd_data,
    output wire          sol_cov_rd_en,
    output wire [   5:0] sol_cov_rd_row,
    output wire          sol_cov_release,
    // WEIGHT BANK
    input  wire [   1:0] wb_sol_hold,
    output wire          sol_wb_we,
    output wire          sol_wb_beam,
    output wire          sol_wb_meta,
    output wire [   5:0] sol_wb_addr,
    output wire [  31:0] sol_wb_wdata,
    output wire [  63:0] sol_wb_ttd,
    output wire [   1:0] sol_wb_done,
    // STATUS
    output wire          sol_busy,
    output wire          sol_writing,
    output wire [  31:0] sol_status,
    output wire [  31:0] sol_cycles,
    output wire [   1:0] sol_ttd_equal,
    output wire [   1:0] sol_commit_busy,
    output wire          sol_done_evt,
    output wire          sol_fault_evt,
    output wire [   1:0] sol_beam_fault_evt,
    output wire [   1:0] sol_commit_evt,
    output wire          sol_abort_done_evt
);

  localparam integer LANES = 8;
  localparam integer TAG_W = 13;
  localparam integer SEL_W = 28;

  // CONFIGURATION STORE
  wire         eng_idle;
  wire [  3:0] cfg_point_age;
  wire         cfg_apply_req;
  wire         cfg_apply_done;
  // Reads are timed on the fixed two-cycle latency of the store, so its valid is
  // not needed.
  /* verilator lint_off UNUSEDSIGNAL */
  wire         cfg_rd_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 31:0] cfg_rd_data;
  wire [  5:0] cfg_k;
  wire [255:0] cfg_f;
  wire [127:0] cfg_ttd;
  wire [ 11:0] cfg_shift;
  wire [ 11:0] cfg_qexp;
  wire         load_cfg_rd_en;
  wire         load_cfg_rd_beam;
  wire         load_cfg_rd_sel;
  wire [  7:0] load_cfg_rd_addr;
  wire         wr_cfg_rd_en;
  wire         wr_cfg_rd_beam;
  wire         wr_cfg_rd_sel;
  wire [  7:0] wr_cfg_rd_addr;

  // Prefetch and check reads never overlap: one runs before a solve, the other
  // in its write phase.
  ayb_cfg_store u_cfg (
      .clk            (clk),
      .rst_n          (rst_n),
      .reg_sol_sel    (reg_sol_sel),
      .reg_sol_write  (reg_sol_write),
      .reg_sol_addr   (reg_sol_addr),
      .reg_sol_wdata  (reg_sol_wdata),
      .reg_sol_strb   (reg_sol_strb),
      .cfg_reg_ready  (sol_reg_ready),
      .cfg_reg_err    (sol_reg_err),
      .cfg_reg_rdata  (sol_reg_rdata),
      .eng_idle       (eng_idle),
      .cfg_point_age  (cfg_point_age),
      .cfg_apply_req  (cfg_apply_req),
      .cfg_apply_done (cfg_apply_done),
      .cfg_rd_en      (load_cfg_rd_en | wr_cfg_rd_en),
      .cfg_rd_beam    (wr_cfg_rd_en ? wr_cfg_rd_beam : load_cfg_rd_beam),
      .cfg_rd_sel     (wr_cfg_rd_en ? wr_cfg_rd_sel : load_cfg_rd_sel),
      .cfg_rd_addr    (wr_cfg_rd_en ? wr_cfg_rd_addr : load_cfg_rd_addr),
      .cfg_rd_valid   (cfg_rd_valid),
      .cfg_rd_data    (cfg_rd_data),
      .cfg_k          (cfg_k),
      .cfg_f          (cfg_f),
      .cfg_ttd        (cfg_ttd),
      .cfg_shift      (cfg_shift),
      .cfg_qexp       (cfg_qexp),
      .cfg_ttd_equal  (sol_ttd_equal),
      .cfg_commit_busy(sol_commit_busy),
      .cfg_commit_evt (sol_commit_evt)
  );

  // CONTROL
  wire          ctl_flush;
  wire          ctl_prefetch_start;
  wire          load_prefetch_done;
  wire          ctl_readout_start;
  wire          load_readout_done;
  wire          ctl_sweep_start;
  wire [   6:0] ctl_piv;
  wire          ctl_advance;
  wire          ctl_gram_clear;
  wire [   7:0] seq_done;
  wire          ctl_main_piv_req;
  wire [   5:0] ctl_main_piv_idx;
  wire [  31:0] ctl_main_piv_value;
  wire          piv_d_valid;
  wire [  31:0] piv_d_value;
  wire          main_valid;
  wire [   5:0] main_idx;
  wire [  31:0] main_q;
  wire          main_bad;
  wire          main_nf;
  wire          ctl_scale_go;
  wire          ctl_q_we;
  wire          ctl_gram_start;
  wire          gram_done;
  wire [   1:0] gram_fault;
  wire [   1:0] gram_nf;
  wire          ctl_tzg_start;
  wire          ctl_back_start;
  wire          back_done;
  wire [   1:0] back_nf;
  wire [  13:0] back_exp_max;
  wire          ctl_write_start;
  wire          wr_done;
  wire          wr_writing;
  wire [   1:0] wr_check_fault;
  wire [   1:0] ctl_part;
  wire [   1:0] ctl_fallback;
  wire          buf_shared_nf;
  wire [   1:0] buf_beam_nf;
  wire [2047:0] buf_d;
  wire [1279:0] buf_g;
  wire [4095:0] buf_t0;
  wire [4095:0] buf_t1;

  ayb_solver_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_run           (reg_run),
      .reg_abort         (reg_abort),
      .reg_beam_adaptive (reg_beam_adaptive),
      .cov_win_start     (cov_win_start),
      .cov_win_end_s2    (cov_win_end_s2),
      .cov_win_ready     (cov_win_ready),
      .cov_window_active (cov_window_active),
      .eng_idle          (eng_idle),
      .cfg_point_age     (cfg_point_age),
      .cfg_apply_req     (cfg_apply_req),
      .cfg_apply_done    (cfg_apply_done),
      .ctl_flush         (ctl_flush),
      .ctl_prefetch_start(ctl_prefetch_start),
      .load_prefetch_done(load_prefetch_done),
      .ctl_readout_start (ctl_readout_start),
      .load_readout_done (load_readout_done),
      .ctl_sweep_start   (ctl_sweep_start),
      .ctl_piv           (ctl_piv),
      .ctl_advance       (ctl_advance),
      .ctl_gram_clear    (ctl_gram_clear),
      .seq_done          (seq_done),
      .ctl_main_piv_req  (ctl_main_piv_req),
      .ctl_main_piv_idx  (ctl_main_piv_idx),
      .ctl_main_piv_value(ctl_main_piv_value),
      .buf_d0            (buf_d[31:0]),
      .piv_d_valid       (piv_d_valid),
      .piv_d_value       (piv_d_value),
      .main_valid        (main_valid),
      .main_idx          (main_idx),
      .main_bad          (main_bad),
      .main_nf           (main_nf),
      .ctl_scale_go      (ctl_scale_go),
      .ctl_q_we          (ctl_q_we),
      .ctl_gram_start    (ctl_gram_start),
      .gram_done         (gram_done),
      .gram_fault        (gram_fault),
      .gram_nf           (gram_nf),
      .ctl_tzg_start     (ctl_tzg_start),
      .ctl_back_start    (ctl_back_start),
      .back_done         (back_done),
      .back_nf           (back_nf),
      .back_exp_max      (back_exp_max),
      .cfg_shift         (cfg_shift),
      .ctl_write_start   (ctl_write_start),
      .wr_done           (wr_done),
      .wr_writing        (wr_writing),
      .wr_check_fault    (wr_check_fault),
      .ctl_part          (ctl_part),
      .ctl_fallback      (ctl_fallback),
      .sol_wb_we         (sol_wb_we),
      .sol_wb_meta       (sol_wb_meta),
      .sol_wb_beam       (sol_wb_beam),
      .sol_wb_done       (sol_wb_done),
      .buf_shared_nf     (buf_shared_nf),
      .buf_beam_nf       (buf_beam_nf),
      .sol_busy          (sol_busy),
      .sol_writing       (sol_writing),
      .sol_status        (sol_status),
      .sol_cycles        (sol_cycles),
      .sol_done_evt      (sol_done_evt),
      .sol_fault_evt     (sol_fault_evt),
      .sol_beam_fault_evt(sol_beam_fault_evt),
      .sol_abort_done_evt(sol_abort_done_evt)
  );

  // LOADER
  reg  [ 31:0] load_ratio;
  wire [511:0] load_f;
  wire [  7:0] load_ram_we;
  wire [  7:0] load_ram_addr;
  wire [511:0] load_ram_data;
  wire [  7:0] load_rhs_we;
  wire [  5:0] load_rhs_addr;
  wire [511:0] load_rhs_data;
  wire [  7:0] load_a_we;
  wire [ 47:0] load_a_idx;
  wire [511:0] load_a_data;
  wire         load_z_we;
  wire [  2:0] load_z_idx;
  wire [ 63:0] load_z_data;
  wire         load_d_we;
  wire [  5:0] load_d_idx;
  wire [ 31:0] load_d_data;

  // The loading ratio is taken once per solve, at the start of the read-out.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_ratio <= 32'd0;
    end else if (ctl_readout_start) begin
      load_ratio <= reg_loading;
    end
  end

  ayb_solver_load u_load (
      .clk                (clk),
      .rst_n              (rst_n),
      .load_flush         (ctl_flush),
      .load_readout_start (ctl_readout_start),
      .load_ratio         (load_ratio),
      .sol_cov_rd_en      (sol_cov_rd_en),
      .sol_cov_rd_row     (sol_cov_rd_row),
      .sol_cov_release    (sol_cov_release),
      .cov_rd_valid       (cov_rd_valid),
      .cov_rd_data        (cov_rd_data),
      .load_readout_done  (load_readout_done),
      .load_prefetch_start(ctl_prefetch_start),
      .load_prefetch_done (load_prefetch_done),
      .cfg_rd_en          (load_cfg_rd_en),
      .cfg_rd_beam        (load_cfg_rd_beam),
      .cfg_rd_sel         (load_cfg_rd_sel),
      .cfg_rd_addr        (load_cfg_rd_addr),
      .cfg_rd_data        (cfg_rd_data),
      .cfg_k              (cfg_k),
      .cfg_f              (cfg_f),
      .load_f             (load_f),
      .load_ram_we        (load_ram_we),
      .load_ram_addr      (load_ram_addr),
      .load_ram_data      (load_ram_data),
      .load_rhs_we        (load_rhs_we),
      .load_rhs_addr      (load_rhs_addr),
      .load_rhs_data      (load_rhs_data),
      .load_a_we          (load_a_we),
      .load_a_idx         (load_a_idx),
      .load_a_data        (load_a_data),
      .load_z_we          (load_z_we),
      .load_z_idx         (load_z_idx),
      .load_z_data        (load_z_data),
      .load_d_we          (load_d_we),
      .load_d_idx         (load_d_idx),
      .load_d_data        (load_d_data),
      .buf_d              (buf_d)
  );

  // LANES
  wire [LANES*SEL_W-1:0] lane_sel;
  wire [      LANES-1:0] res_valid;
  wire [LANES*TAG_W-1:0] res_tag;
  wire [   LANES*64-1:0] res_data;
  wire [   LANES*64-1:0] lane_acc;
  wire [   LANES*64-1:0] lane_x;
  wire [   LANES*64-1:0] lane_y;
  wire                   seq_back_start;
  wire [            5:0] seq_back_row;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire             op_valid;
      wire             op_ram_rd;
      wire             op_rhs_rd;
      wire [      7:0] op_ram_addr;
      wire [      5:0] op_rhs_addr;
      wire             op_acc_ram;
      wire             op_acc_rhs;
      wire             op_x_rhs;
      wire             op_y_ram;
      wire             op_conj;
      wire             op_wr_ram;
      wire             op_wr_rhs;
      wire [TAG_W-1:0] op_tag;

      ayb_solver_seq #(
          .LANE(lane)
      ) u_seq (
          .clk            (clk),
          .rst_n          (rst_n),
          .seq_flush      (ctl_flush),
          .seq_sweep_start(ctl_sweep_start),
          .seq_piv        (ctl_piv),
          .seq_scale_go   (ctl_scale_go),
          .seq_tzg_start  (ctl_tzg_start),
          .seq_back_start (seq_back_start),
          .seq_back_row   (seq_back_row),
          .seq_done       (seq_done[lane]),
          .op_valid       (op_valid),
          .op_ram_rd      (op_ram_rd),
          .op_rhs_rd      (op_rhs_rd),
          .op_ram_addr    (op_ram_addr),
          .op_rhs_addr    (op_rhs_addr),
          .op_acc_ram     (op_acc_ram),
          .op_acc_rhs     (op_acc_rhs),
          .op_x_rhs       (op_x_rhs),
          .op_y_ram       (op_y_ram),
          .op_conj        (op_conj),
          .op_wr_ram      (op_wr_ram),
          .op_wr_rhs      (op_wr_rhs),
          .op_tag         (op_tag),
          .op_sel         (lane_sel[SEL_W*lane+:SEL_W])
      );

      ayb_solver_lane #(
          .TAG_W(TAG_W)
      ) u_lane (
          .clk          (clk),
          .rst_n        (rst_n),
          .lane_flush   (ctl_flush),
          .op_valid     (op_valid),
          .op_ram_rd    (op_ram_rd),
          .op_rhs_rd    (op_rhs_rd),
          .op_ram_addr  (op_ram_addr),
          .op_rhs_addr  (op_rhs_addr),
          .op_acc_ram   (op_acc_ram),
          .op_acc_rhs   (op_acc_rhs),
          .op_x_rhs     (op_x_rhs),
          .op_y_ram     (op_y_ram),
          .op_conj      (op_conj),
          .op_wr_ram    (op_wr_ram),
          .op_wr_rhs    (op_wr_rhs),
          .op_tag       (op_tag),
          .ext_acc      (lane_acc[64*lane+:64]),
          .ext_x        (lane_x[64*lane+:64]),
          .ext_y        (lane_y[64*lane+:64]),
          .load_ram_we  (load_ram_we[lane]),
          .load_ram_addr(load_ram_addr),
          .load_ram_data(load_ram_data[64*lane+:64]),
          .load_rhs_we  (load_rhs_we[lane]),
          .load_rhs_addr(load_rhs_addr),
          .load_rhs_data(load_rhs_data[64*lane+:64]),
          .res_valid    (res_valid[lane]),
          .res_tag      (res_tag[TAG_W*lane+:TAG_W]),
          .res_data     (res_data[64*lane+:64])
      );
    end
  endgenerate

  // PIVOT UNIT
  wire        gram_piv_req;
  wire        gram_piv_beam;
  wire [31:0] gram_piv_value;
  wire        gram_piv_valid;
  wire        gram_piv_beam_out;
  wire [31:0] gram_piv_q;
  wire        gram_piv_bad;

  ayb_solver_pivot u_pivot (
      .clk          (clk),
      .rst_n        (rst_n),
      .piv_flush    (ctl_flush),
      .main_req     (ctl_main_piv_req),
      .main_idx     (ctl_main_piv_idx),
      .main_value   (ctl_main_piv_value),
      .main_valid   (main_valid),
      .main_idx_out (main_idx),
      .main_q       (main_q),
      .main_bad     (main_bad),
      .main_nf      (main_nf),
      .gram_req     (gram_piv_req),
      .gram_beam    (gram_piv_beam),
      .gram_value   (gram_piv_value),
      .gram_valid   (gram_piv_valid),
      .gram_beam_out(gram_piv_beam_out),
      .gram_q       (gram_piv_q),
      .gram_bad     (gram_piv_bad)
  );

  // COLUMN BUFFERS
  wire [511:0] gram_g;
  wire [127:0] back_w;
  wire         back_t_we;
  wire         back_t_beam;
  wire [  5:0] back_t_idx;
  wire [ 63:0] back_t_data;
  wire         wr_t_we;
  wire         wr_t_beam;
  wire [  5:0] wr_t_idx;
  wire [ 63:0] wr_t_data;

  ayb_solver_colbuf u_colbuf (
      .clk           (clk),
      .rst_n         (rst_n),
      .lane_sel      (lane_sel),
      .lane_acc      (lane_acc),
      .lane_x        (lane_x),
      .lane_y        (lane_y),
      .res_valid     (res_valid),
      .res_tag       (res_tag),
      .res_data      (res_data),
      .buf_advance   (ctl_advance),
      .buf_gram_clear(ctl_gram_clear),
      .buf_piv       (ctl_piv[5:0]),
      .load_a_we     (load_a_we),
      .load_a_idx    (load_a_idx),
      .load_a_data   (load_a_data),
      .load_z_we     (load_z_we),
      .load_z_idx    (load_z_idx),
      .load_z_data   (load_z_data),
      .load_d_we     (load_d_we),
      .load_d_idx    (load_d_idx),
      .load_d_data   (load_d_data),
      .piv_q         (main_q),
      .piv_q_we      (ctl_q_we),
      .piv_q_idx     (main_idx),
      .piv_d_valid   (piv_d_valid),
      .piv_d_value   (piv_d_value),
      .gram_g        (gram_g),
      .back_w        (back_w),
      .back_t_we     (back_t_we | wr_t_we),
      .back_t_beam   (wr_t_we ? wr_t_beam : back_t_beam),
      .back_t_idx    (wr_t_we ? wr_t_idx : back_t_idx),
      .back_t_data   (wr_t_we ? wr_t_data : back_t_data),
      .buf_d         (buf_d),
      .buf_g         (buf_g),
      .buf_t0        (buf_t0),
      .buf_t1        (buf_t1),
      .buf_shared_nf (buf_shared_nf),
      .buf_beam_nf   (buf_beam_nf)
  );

  // CONSTRAINT SOLVE
  ayb_solver_gram u_gram (
      .clk             (clk),
      .rst_n           (rst_n),
      .gram_flush      (ctl_flush),
      .gram_start      (ctl_gram_start),
      .gram_done       (gram_done),
      .cfg_k           (cfg_k),
      .buf_g           (buf_g),
      .load_f          (load_f),
      .gram_piv_req    (gram_piv_req),
      .gram_piv_beam   (gram_piv_beam),
      .gram_piv_value  (gram_piv_value),
      .gram_piv_valid  (gram_piv_valid),
      .gram_piv_beam_in(gram_piv_beam_out),
      .gram_piv_q      (gram_piv_q),
      .gram_piv_bad    (gram_piv_bad),
      .gram_g          (gram_g),
      .gram_fault      (gram_fault),
      .gram_nf         (gram_nf)
  );

  // BACK SUBSTITUTION
  ayb_solver_back u_back (
      .clk           (clk),
      .rst_n         (rst_n),
      .back_flush    (ctl_flush),
      .back_start    (ctl_back_start),
      .back_done     (back_done),
      .buf_d         (buf_d),
      .buf_t0        (buf_t0),
      .buf_t1        (buf_t1),
      .seq_back_start(seq_back_start),
      .seq_back_row  (seq_back_row),
      .back_w        (back_w),
      .back_t_we     (back_t_we),
      .back_t_beam   (back_t_beam),
      .back_t_idx    (back_t_idx),
      .back_t_data   (back_t_data),
      .back_exp_max  (back_exp_max),
      .back_nf       (back_nf)
  );

  // NORMALIZATION, CONSTRAINT CHECK AND BANK WRITE
  ayb_solver_write u_write (
      .clk              (clk),
      .rst_n            (rst_n),
      .wr_flush         (ctl_flush),
      .wr_start         (ctl_write_start),
      .wr_done          (wr_done),
      .wr_part          (ctl_part),
      .wr_solve_fallback(ctl_fallback),
      .wr_check_fault   (wr_check_fault),
      .back_exp_max     (back_exp_max),
      .cfg_k            (cfg_k),
      .cfg_f            (cfg_f),
      .cfg_shift        (cfg_shift),
      .cfg_qexp         (cfg_qexp),
      .cfg_ttd          (cfg_ttd),
      .buf_t0           (buf_t0),
      .buf_t1           (buf_t1),
      .wr_cfg_rd_en     (wr_cfg_rd_en),
      .wr_cfg_rd_beam   (wr_cfg_rd_beam),
      .wr_cfg_rd_sel    (wr_cfg_rd_sel),
      .wr_cfg_rd_addr   (wr_cfg_rd_addr),
      .cfg_rd_data      (cfg_rd_data),
      .wr_t_we          (wr_t_we),
      .wr_t_beam        (wr_t_beam),
      .wr_t_idx         (wr_t_idx),
      .wr_t_data        (wr_t_data),
      .wb_sol_hold      (wb_sol_hold),
      .sol_wb_we        (sol_wb_we),
      .sol_wb_beam      (sol_wb_beam),
      .sol_wb_meta      (sol_wb_meta),
      .sol_wb_addr      (sol_wb_addr),
      .sol_wb_wdata     (sol_wb_wdata),
      .sol_wb_ttd       (sol_wb_ttd),
      .sol_wb_done      (sol_wb_done),
      .wr_writing       (wr_writing)
  );

endmodule
