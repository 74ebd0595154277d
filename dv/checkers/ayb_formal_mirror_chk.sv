// Concurrent forms of the formal properties, bound to the units for the top-level tests.
module ayb_wbank_mirror_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        ing_beat_valid_s1,
    input logic [ 1:0] reg_beam_adaptive,
    input logic [14:0] reg_swap_offset,
    input logic        reg_abort,
    input logic        reg_wb_sel,
    input logic        reg_wb_write,
    input logic [15:0] reg_wb_addr,
    input logic [31:0] reg_wb_wdata,
    input logic [ 3:0] reg_wb_strb,
    input logic        wb_reg_ready,
    input logic        wb_reg_err,
    input logic        cov_win_end_s2,
    input logic        sol_wb_we,
    input logic        sol_wb_beam,
    input logic [ 1:0] sol_wb_done,
    input logic [47:0] wb_count,
    input logic [ 3:0] wb_tag_s2,
    input logic [ 3:0] wb_tag_s3,
    input logic [ 3:0] wb_tag_s4,
    input logic [ 3:0] wb_tag_s5,
    input logic [ 1:0] wb_live,
    input logic [ 1:0] wb_armed,
    input logic [ 1:0] wb_auto_pending,
    input logic [ 1:0] wb_swap_evt,
    input logic [ 1:0] wb_late_evt,
    input logic [ 3:0] bank_we             // slot 2 b + k, any field
);

  `include "ayb_params.vh"
  `include "ayb_regmap.vh"

  localparam int HOLD_W = AYB_CNT_W - AYB_APB_DATA_W;
  localparam int DIST_W = AYB_SWAP_OFFSET_W + 2;
  localparam logic [DIST_W-1:0] DIST_MAX = '1;
  localparam logic [DIST_W-1:0] BEAT_SAMPLES = 2;

  // HOST DECODE
  wire [3:0] mir_block = reg_wb_addr[15:12];
  wire [15:0] mir_off = {4'd0, reg_wb_addr[11:2], 2'b00};
  wire mir_in_beam = mir_block == 4'd1 || mir_block == 4'd2;
  wire mir_beam = mir_block == 4'd2;
  wire mir_off_shadow = mir_off == AYB_BEAM_SHADOW_SCALE || mir_off == AYB_BEAM_SHADOW_TTD_LO ||
      mir_off == AYB_BEAM_SHADOW_TTD_HI ||
      (mir_off >= AYB_BEAM_SHADOW_W && mir_off < AYB_BEAM_LIVE_W);
  wire mir_wr = reg_wb_sel && wb_reg_ready && !wb_reg_err && reg_wb_write && reg_wb_strb != 4'b0000;

  logic [1:0] mir_shadow_req;
  logic [1:0] mir_host_we;
  logic [1:0] mir_eng_we;
  logic [1:0] mir_arm_we;
  logic [1:0] mir_hold_we;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      mir_shadow_req[b] = reg_wb_sel && reg_wb_write && mir_in_beam && mir_beam == b[0] &&
          mir_off_shadow;
      mir_host_we[b] = mir_wr && mir_in_beam && mir_beam == b[0] && mir_off_shadow;
      mir_eng_we[b] = sol_wb_we && sol_wb_beam == b[0];
      mir_arm_we[b] = mir_wr && reg_wb_strb == 4'b1111 && mir_in_beam && mir_beam == b[0] &&
          mir_off == AYB_BEAM_ARM_LO;
      mir_hold_we[b] = mir_wr && mir_in_beam && mir_beam == b[0] && mir_off == AYB_BEAM_ARM_HI;
    end
  end

  // TAGS IN STAGES 6 TO 8
  logic [3:0] mir_tag_s6;
  logic [3:0] mir_tag_s7;
  logic [3:0] mir_tag_s8;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_tag_s6 <= '0;
      mir_tag_s7 <= '0;
      mir_tag_s8 <= '0;
    end else begin
      mir_tag_s6 <= wb_tag_s5;
      mir_tag_s7 <= mir_tag_s6;
      mir_tag_s8 <= mir_tag_s7;
    end
  end

  wire [27:0] mir_tags = {
    wb_tag_s2, wb_tag_s3, wb_tag_s4, wb_tag_s5, mir_tag_s6, mir_tag_s7, mir_tag_s8
  };
  logic [13:0] mir_tags0;
  logic [13:0] mir_tags1;

  always_comb begin
    for (int stage = 0; stage < 7; stage++) begin
      mir_tags0[2*stage+:2] = mir_tags[4*stage+:2];
      mir_tags1[2*stage+:2] = mir_tags[4*stage+2+:2];
    end
  end

  wire [3:0] mir_referenced = {|mir_tags1, !(&mir_tags1), |mir_tags0, !(&mir_tags0)};

  // SWAP MODEL
  logic [1:0] mir_armed;
  logic [2*AYB_CNT_W-1:0] mir_arm_index;
  logic [2*HOLD_W-1:0] mir_arm_hold;
  logic [1:0] mir_pending;
  logic [1:0] mir_result;
  logic [2*DIST_W-1:0] mir_dist;
  logic [2*DIST_W-1:0] mir_offset;

  logic [1:0] mir_swap;
  logic [1:0] mir_swap_lane1;
  logic [1:0] mir_late;
  logic [1:0] mir_manual_swap;
  logic [1:0] mir_auto_swap;

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic [AYB_CNT_W-1:0] lag0;
      logic [AYB_CNT_W-1:0] lag1;
      logic [DIST_W-1:0] here;
      logic [DIST_W-1:0] offset;
      logic manual_go;
      logic auto_go;
      lag0 = wb_count - mir_arm_index[AYB_CNT_W*b+:AYB_CNT_W];
      lag1 = wb_count + 48'd1 - mir_arm_index[AYB_CNT_W*b+:AYB_CNT_W];
      manual_go = ing_beat_valid_s1 && mir_armed[b] && !reg_beam_adaptive[b];
      here = cov_win_end_s2 ? BEAT_SAMPLES : mir_dist[DIST_W*b+:DIST_W];
      offset = mir_offset[DIST_W*b+:DIST_W];
      auto_go = ing_beat_valid_s1 && mir_pending[b] && (mir_result[b] || sol_wb_done[b]) &&
          reg_beam_adaptive[b] && !reg_abort && !cov_win_end_s2;
      mir_manual_swap[b] = manual_go && (!lag0[AYB_CNT_W-1] || !lag1[AYB_CNT_W-1]);
      mir_auto_swap[b] = auto_go && (here >= offset || {1'b0, here} + 1'b1 == {1'b0, offset});
      mir_swap[b] = mir_manual_swap[b] || mir_auto_swap[b];
      mir_swap_lane1[b] = (manual_go && lag0[AYB_CNT_W-1] && !lag1[AYB_CNT_W-1]) ||
          (auto_go && {1'b0, here} + 1'b1 == {1'b0, offset});
      mir_late[b] = (manual_go && !lag0[AYB_CNT_W-1] && lag0 != '0) || (auto_go && here > offset);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_armed     <= '0;
      mir_arm_index <= '0;
      mir_arm_hold  <= '0;
      mir_pending   <= '0;
      mir_result    <= '0;
      mir_dist      <= '0;
      mir_offset    <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        logic [DIST_W-1:0] step;
        if (mir_hold_we[b] && reg_wb_strb[0]) mir_arm_hold[HOLD_W*b+:8] <= reg_wb_wdata[7:0];
        if (mir_hold_we[b] && reg_wb_strb[1]) mir_arm_hold[HOLD_W*b+8+:8] <= reg_wb_wdata[15:8];
        if (mir_arm_we[b]) begin
          mir_armed[b] <= 1'b1;
          mir_arm_index[AYB_CNT_W*b+:AYB_CNT_W] <= {mir_arm_hold[HOLD_W*b+:HOLD_W], reg_wb_wdata};
        end else if (mir_manual_swap[b] || reg_beam_adaptive[b]) begin
          mir_armed[b] <= 1'b0;
        end

        step = cov_win_end_s2 ? BEAT_SAMPLES : mir_dist[DIST_W*b+:DIST_W];
        if (ing_beat_valid_s1 && step < DIST_MAX - BEAT_SAMPLES) step = step + BEAT_SAMPLES;
        mir_dist[DIST_W*b+:DIST_W] <= step;

        if (reg_abort || (mir_pending[b] && !reg_beam_adaptive[b])) begin
          mir_pending[b] <= 1'b0;
          mir_result[b]  <= 1'b0;
        end else if (cov_win_end_s2 && reg_beam_adaptive[b]) begin
          mir_pending[b] <= 1'b1;
          mir_result[b] <= 1'b0;
          mir_offset[DIST_W*b+:DIST_W] <= {2'b00, reg_swap_offset};
        end else if (mir_auto_swap[b]) begin
          mir_pending[b] <= 1'b0;
          mir_result[b]  <= 1'b0;
        end else if (sol_wb_done[b] && mir_pending[b]) begin
          mir_result[b] <= 1'b1;
        end
      end
    end
  end

  // PREVIOUS CYCLE
  logic [1:0] mir_swap_q;
  logic [1:0] mir_swap_lane1_q;
  logic [1:0] mir_late_q;
  logic [1:0] mir_live_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_swap_q       <= '0;
      mir_swap_lane1_q <= '0;
      mir_late_q       <= '0;
      mir_live_q       <= '0;
    end else begin
      mir_swap_q       <= mir_swap;
      mir_swap_lane1_q <= mir_swap_lane1;
      mir_late_q       <= mir_late;
      mir_live_q       <= wb_live;
    end
  end

  // ENVIRONMENT
  a_end_after_valid_beat :
  assert property (@(posedge clk) disable iff (!rst_n) cov_win_end_s2 |-> $past(ing_beat_valid_s1));

  a_offset_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) {17'd0, reg_swap_offset} <= AYB_SWAP_OFFSET_MAX);

  // REFERENCED BANKS
  a_referenced_not_written :
  assert property (@(posedge clk) disable iff (!rst_n) (bank_we & mir_referenced) == '0);

  a_live_not_written :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_we & {wb_live[1], !wb_live[1], wb_live[0], !wb_live[0]}) == '0);

  // SHADOW OWNERSHIP
  wire [1:0] mir_writer = (mir_host_we & ~reg_beam_adaptive) |
      (mir_eng_we & reg_beam_adaptive & mir_pending & {2{!reg_abort}});

  a_writer_owns_shadow :
  assert property (@(posedge clk) disable iff (!rst_n)
      (bank_we & ~{mir_writer[1], mir_writer[1], mir_writer[0], mir_writer[0]}) == '0);

  a_host_shadow_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      (mir_shadow_req & reg_beam_adaptive & ~{2{wb_reg_ready && wb_reg_err}}) == '0);

  // SWAP DECISIONS
  a_swap_as_scheduled :
  assert property (@(posedge clk) disable iff (!rst_n) wb_swap_evt == mir_swap_q);

  a_late_as_scheduled :
  assert property (@(posedge clk) disable iff (!rst_n) wb_late_evt == mir_late_q);

  a_live_flips_on_swap :
  assert property (@(posedge clk) disable iff (!rst_n) (wb_live ^ mir_live_q) == mir_swap_q);

  a_tag_lane1_live :
  assert property (@(posedge clk) disable iff (!rst_n) {wb_tag_s2[3], wb_tag_s2[1]} == wb_live);

  a_tag_lane0_live :
  assert property (@(posedge clk) disable iff (!rst_n)
      {wb_tag_s2[2], wb_tag_s2[0]} == (wb_live ^ mir_swap_lane1_q));

  a_armed_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb_armed == mir_armed);

  a_auto_pending_once :
  assert property (@(posedge clk) disable iff (!rst_n) wb_auto_pending == mir_pending);

  a_count_even :
  assert property (@(posedge clk) disable iff (!rst_n) !wb_count[0]);

endmodule

module ayb_cfg_store_mirror_chk (
    input logic          clk,
    input logic          rst_n,
    input logic          reg_sol_sel,
    input logic          reg_sol_write,
    input logic [  15:0] reg_sol_addr,
    input logic [  31:0] reg_sol_wdata,
    input logic [   3:0] reg_sol_strb,
    input logic          cfg_reg_ready,
    input logic          cfg_reg_err,
    input logic          eng_idle,
    input logic          cfg_apply_req,
    input logic          cfg_apply_done,
    input logic          cfg_rd_en,
    input logic          cfg_rd_beam,
    input logic          cfg_rd_sel,
    input logic [   5:0] cfg_k,
    input logic [ 255:0] cfg_f,
    input logic [ 127:0] cfg_ttd,
    input logic [  11:0] cfg_shift,
    input logic [  11:0] cfg_qexp,
    input logic [   1:0] cfg_commit_busy,
    input logic [   1:0] cfg_commit_evt,
    input logic          init_active,
    input logic [   1:0] copy_busy,        // copy starting or running
    input logic [ 413:0] pend_flops,       // beam b at 207 b: {f, ttd, shift, qexp, k}
    input logic [4095:0] pend_qw,
    input logic [4095:0] cmt_qw
);

  `include "ayb_params.vh"
  `include "ayb_regmap.vh"

  localparam int FLOPS_W = 207;
  localparam int QW_W = AYB_NUM_DOF * AYB_CPLX_W;

  // ENGINE CONTRACT
  logic mir_asked;
  logic mir_granted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_asked   <= 1'b0;
      mir_granted <= 1'b0;
    end else if (eng_idle) begin
      mir_asked   <= 1'b0;
      mir_granted <= 1'b0;
    end else if (cfg_apply_req) begin
      mir_asked   <= 1'b1;
      mir_granted <= 1'b0;
    end else if (cfg_apply_done && mir_asked) begin
      mir_asked   <= 1'b0;
      mir_granted <= 1'b1;
    end
  end

  a_engine_reads_granted :
  assert property (@(posedge clk) disable iff (!rst_n) cfg_rd_en |-> mir_granted && !eng_idle);

  // HOST DECODE
  wire mir_beam0 = reg_sol_addr[15:12] == 4'd1 && !reg_sol_addr[11];
  wire mir_beam1 = reg_sol_addr[15:12] == 4'd2 && !reg_sol_addr[11];
  wire [15:0] mir_off = {5'd0, reg_sol_addr[10:2], 2'b00};
  wire mir_pending_field = mir_off == AYB_BEAM_CFG_K || mir_off == AYB_BEAM_CFG_SCALE ||
      mir_off == AYB_BEAM_CFG_TTD_LO || mir_off == AYB_BEAM_CFG_TTD_HI ||
      (mir_off >= AYB_BEAM_CFG_F && mir_off < AYB_BEAM_CFG_F + 16'h0010) ||
      mir_off >= AYB_BEAM_CFG_QW;
  wire mir_write = reg_sol_sel && reg_sol_write && cfg_reg_ready && reg_sol_strb != 4'b0000;
  wire [1:0] mir_beam = {mir_beam1, mir_beam0};
  wire [1:0] mir_pending_write = {2{mir_write && mir_pending_field}} & mir_beam;
  wire [1:0] mir_commit_write = {2{
    mir_write && mir_off == AYB_BEAM_CFG_COMMIT && reg_sol_wdata[0]
  }} & mir_beam;
  wire [1:0] mir_commit_accept = mir_commit_write & {2{!cfg_reg_err}};

  // COMMIT MODEL
  logic [1:0] mir_outstanding;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mir_outstanding <= '0;
    else mir_outstanding <= (mir_outstanding & ~cfg_commit_evt) | mir_commit_accept;
  end

  // PREVIOUS CYCLE
  wire [FLOPS_W-1:0] mir_cmt0 = {
    cfg_f[127:0], cfg_ttd[63:0], cfg_shift[5:0], cfg_qexp[5:0], cfg_k[2:0]
  };
  wire [FLOPS_W-1:0] mir_cmt1 = {
    cfg_f[255:128], cfg_ttd[127:64], cfg_shift[11:6], cfg_qexp[11:6], cfg_k[5:3]
  };
  logic [1:0] mir_busy_q;
  logic [413:0] mir_pend_flops_q;
  logic [4095:0] mir_pend_qw_q;
  logic [FLOPS_W-1:0] mir_cmt0_q;
  logic [FLOPS_W-1:0] mir_cmt1_q;
  logic [4095:0] mir_cmt_qw_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_busy_q       <= '0;
      mir_pend_flops_q <= '0;
      mir_pend_qw_q    <= '0;
      mir_cmt0_q       <= '0;
      mir_cmt1_q       <= '0;
      mir_cmt_qw_q     <= '0;
    end else begin
      mir_busy_q       <= cfg_commit_busy;
      mir_pend_flops_q <= pend_flops;
      mir_pend_qw_q    <= pend_qw;
      mir_cmt0_q       <= mir_cmt0;
      mir_cmt1_q       <= mir_cmt1;
      mir_cmt_qw_q     <= cmt_qw;
    end
  end

  // The committed copy leaves reset at its reset values, not at zero, so the
  // first cycle after reset is not compared.
  logic mir_settled_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mir_settled_q <= 1'b0;
    else mir_settled_q <= 1'b1;
  end

  // PENDING WRITES REFUSED WHILE A COMMIT WAITS
  a_pending_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((mir_pending_write | mir_commit_write) & cfg_commit_busy & ~{2{cfg_reg_err}}) == '0);

  a_pending_stable_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_busy_q[0] |-> {pend_flops[FLOPS_W-1:0], pend_qw[QW_W-1:0]} ==
      {mir_pend_flops_q[FLOPS_W-1:0], mir_pend_qw_q[QW_W-1:0]});

  a_pending_stable_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_busy_q[1] |-> {pend_flops[2*FLOPS_W-1:FLOPS_W], pend_qw[2*QW_W-1:QW_W]} ==
      {mir_pend_flops_q[2*FLOPS_W-1:FLOPS_W], mir_pend_qw_q[2*QW_W-1:QW_W]});

  // ONE EFFECT PER ACCEPTED COMMIT
  a_busy_until_commit :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_commit_busy == (mir_outstanding & ~cfg_commit_evt));

  a_commit_requested :
  assert property (@(posedge clk) disable iff (!rst_n) (cfg_commit_evt & ~mir_outstanding) == '0);

  a_committed_stable_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_settled_q && !cfg_commit_evt[0] |-> {mir_cmt0, cmt_qw[QW_W-1:0]} == {mir_cmt0_q, mir_cmt_qw_q[QW_W-1:0]});

  a_committed_stable_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_settled_q && !cfg_commit_evt[1] |-> {mir_cmt1, cmt_qw[2*QW_W-1:QW_W]} ==
      {mir_cmt1_q, mir_cmt_qw_q[2*QW_W-1:QW_W]});

  // PENDING EQUALS COMMITTED AFTER A COMMIT
  a_commit_copies_0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_commit_evt[0] |-> {mir_cmt0, cmt_qw[QW_W-1:0]} ==
      {pend_flops[FLOPS_W-1:0], pend_qw[QW_W-1:0]});

  a_commit_copies_1 :
  assert property (@(posedge clk) disable iff (!rst_n)
      cfg_commit_evt[1] |-> {mir_cmt1, cmt_qw[2*QW_W-1:QW_W]} ==
      {pend_flops[2*FLOPS_W-1:FLOPS_W], pend_qw[2*QW_W-1:QW_W]});

  // ENGINE READS
  a_no_read_during_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      ({2{cfg_rd_en}} & {cfg_rd_beam, !cfg_rd_beam} & copy_busy) == '0);

  a_no_read_during_clear :
  assert property (@(posedge clk) disable iff (!rst_n) !(cfg_rd_en && !cfg_rd_sel && init_active));

endmodule

module ayb_regs_mirror_chk (
    input logic         clk,
    input logic         rst_n,
    input logic         psel,
    input logic         penable,
    input logic         pwrite,
    input logic [ 15:0] paddr,
    input logic [ 31:0] pwdata,
    input logic [  3:0] pstrb,
    input logic [ 31:0] prdata,
    input logic         pready,
    input logic         pslverr,
    input logic         fetch,          // read data of a unit arrives
    input logic         reg_wb_sel,
    input logic         reg_wb_write,
    input logic [ 15:0] reg_wb_addr,
    input logic [ 31:0] reg_wb_wdata,
    input logic [  3:0] reg_wb_strb,
    input logic         wb_reg_ready,
    input logic         wb_reg_err,
    input logic [ 31:0] wb_reg_rdata,
    input logic         reg_sol_sel,
    input logic         reg_sol_write,
    input logic [ 15:0] reg_sol_addr,
    input logic [ 31:0] reg_sol_wdata,
    input logic [  3:0] reg_sol_strb,
    input logic         sol_reg_ready,
    input logic         sol_reg_err,
    input logic [ 31:0] sol_reg_rdata,
    input logic [669:0] settings        // every setting driven to the units
);

  wire mir_access = psel && penable;
  wire mir_port_sel = reg_wb_sel || reg_sol_sel;
  wire mir_wb_answer = reg_wb_sel && wb_reg_ready;
  wire mir_sol_answer = reg_sol_sel && sol_reg_ready;
  wire mir_wb_fetch = mir_wb_answer && !reg_wb_write && !wb_reg_err;
  wire mir_sol_fetch = mir_sol_answer && !reg_sol_write && !sol_reg_err;
  wire mir_answer_err = mir_wb_answer ? wb_reg_err : sol_reg_err;

  // PWDATA carries nothing in a read and may change there
  wire [31:0] mir_apb_wdata = pwrite ? pwdata : 32'h0;
  wire [31:0] mir_wb_wdata = reg_wb_write ? reg_wb_wdata : 32'h0;
  wire [31:0] mir_sol_wdata = reg_sol_write ? reg_sol_wdata : 32'h0;
  wire [52:0] mir_wb_request = {reg_wb_write, reg_wb_addr, mir_wb_wdata, reg_wb_strb};
  wire [52:0] mir_sol_request = {reg_sol_write, reg_sol_addr, mir_sol_wdata, reg_sol_strb};

  logic [669:0] mir_settings_q;
  logic mir_write_taken_q;
  logic mir_open_q;
  logic mir_local_q;
  logic mir_reply_q;
  logic mir_reply_err_q;
  logic mir_fetch_q;
  logic mir_fetch_wb_q;
  logic mir_pready_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_settings_q    <= '0;
      mir_write_taken_q <= 1'b0;
      mir_open_q        <= 1'b0;
      mir_local_q       <= 1'b0;
      mir_reply_q       <= 1'b0;
      mir_reply_err_q   <= 1'b0;
      mir_fetch_q       <= 1'b0;
      mir_fetch_wb_q    <= 1'b0;
      mir_pready_q      <= 1'b0;
    end else begin
      mir_settings_q    <= settings;
      mir_write_taken_q <= mir_access && pwrite && !pready && !mir_port_sel && mir_settled_q;
      mir_open_q        <= mir_access && !pready;
      mir_local_q       <= mir_access && !pready && !fetch && !mir_port_sel && mir_settled_q;
      mir_reply_q       <= (mir_wb_answer || mir_sol_answer) && !mir_wb_fetch && !mir_sol_fetch;
      mir_reply_err_q   <= mir_answer_err;
      mir_fetch_q       <= mir_wb_fetch || mir_sol_fetch;
      mir_fetch_wb_q    <= mir_wb_fetch;
      mir_pready_q      <= pready;
    end
  end

  // RESET
  // Reset values are not compared here, so the first cycle after reset is skipped.
  // The port opens in the second cycle, so nothing is taken in the first.
  logic mir_settled_q;
  logic mir_answered_q;  // an answer is possible from the third cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_settled_q  <= 1'b0;
      mir_answered_q <= 1'b0;
    end else begin
      mir_settled_q  <= 1'b1;
      mir_answered_q <= mir_settled_q;
    end
  end

  // Checked from the second clock in reset, because with random power-up state
  // the reset may start low without an edge and the flops clear at the first clock.
  a_quiet_in_reset :
  assert property (@(posedge clk)
      !rst_n |=> !rst_n |-> !pready && !pslverr && prdata == '0 && !reg_wb_sel && !reg_sol_sel);

  a_no_ready_after_release :
  assert property (@(posedge clk) rst_n && !mir_answered_q |-> !pready);

  a_closed_after_release :
  assert property (@(posedge clk) rst_n && !mir_settled_q |-> !reg_wb_sel && !reg_sol_sel);

  a_nothing_taken_after_release :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_settled_q && !mir_answered_q |-> !pready && settings == mir_settings_q);

  // RESPONSE FROM FLOPS
  a_err_with_ready :
  assert property (@(posedge clk) disable iff (!rst_n) !pslverr || pready);

  a_rdata_with_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      prdata == '0 || (pready && !pwrite && !pslverr));

  a_fetch_no_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fetch |-> !pready && mir_access);

  a_ready_after_access :
  assert property (@(posedge clk) disable iff (!rst_n) mir_settled_q && pready |-> mir_open_q);

  a_ready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) mir_pready_q |-> !pready);

  // HOST PORTS
  a_one_unit :
  assert property (@(posedge clk) disable iff (!rst_n) !(reg_wb_sel && reg_sol_sel));

  a_sel_in_access :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_port_sel |-> mir_access && !pready && !fetch);

  a_wb_request_is_apb :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wb_sel |-> mir_wb_request == {pwrite, paddr, mir_apb_wdata, pstrb});

  a_sol_request_is_apb :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_sol_sel |-> mir_sol_request == {pwrite, paddr, mir_apb_wdata, pstrb});

  a_wb_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_wb_sel && !wb_reg_ready |=> reg_wb_sel && mir_wb_request == $past(
      mir_wb_request
  ));

  a_sol_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      reg_sol_sel && !sol_reg_ready |=> reg_sol_sel && mir_sol_request == $past(
      mir_sol_request
  ));

  a_wb_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) mir_wb_answer |=> !reg_wb_sel);

  a_sol_answer_once :
  assert property (@(posedge clk) disable iff (!rst_n) mir_sol_answer |=> !reg_sol_sel);

  // WAIT STATES
  a_local_one_wait :
  assert property (@(posedge clk) disable iff (!rst_n) mir_settled_q && mir_local_q |-> pready);

  a_unit_reply :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_settled_q && mir_reply_q |-> pready && pslverr == mir_reply_err_q);

  a_unit_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_settled_q && mir_fetch_q |-> fetch && !pready && !mir_port_sel);

  a_fetch_data :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_settled_q && fetch |=> pready && !pslverr &&
      prdata == $past(
      mir_fetch_wb_q ? wb_reg_rdata : sol_reg_rdata
  ));

  // ONE WRITE EFFECT PER ACCESS
  a_setting_by_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      mir_settled_q && settings != mir_settings_q |-> mir_write_taken_q && pready && !pslverr);

endmodule

module ayb_reset_mirror_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [15:0] paddr,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr
);

  `include "ayb_regmap.vh"

  logic [1:0] mir_high;  // raw reset high at the last two edges
  logic mir_out_q;
  logic mir_first_read_q;
  logic mir_first_read_qq;
  wire mir_out = rst_n && mir_high == 2'b11;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mir_high          <= 2'b00;
      mir_out_q         <= 1'b0;
      mir_first_read_q  <= 1'b0;
      mir_first_read_qq <= 1'b0;
    end else begin
      mir_high <= {mir_high[0], 1'b1};
      mir_out_q <= mir_out;
      mir_first_read_q <= mir_out && !mir_out_q && psel && penable && !pwrite &&
          paddr[15:2] == AYB_REG_ID[15:2];
      mir_first_read_qq <= mir_first_read_q;
    end
  end

  // A flop behind the reset synchronizer keeps its random start value until the
  // first clock edge when the synchronizer's output also starts low, because no
  // reset edge reaches it. That first edge is not checked.
  bit mir_clocked = 1'b0;

  always @(posedge clk) mir_clocked <= 1'b1;

  a_pready_after_release :
  assert property (@(posedge clk) mir_clocked && pready |-> mir_out);

  // A read whose first access cycle is the first cycle out of reset is taken
  // in the second, because the port opens one cycle later.
  a_first_access_waits :
  assert property (@(posedge clk) mir_out && mir_first_read_q |-> !pready);

  a_first_access_completes :
  assert property (@(posedge clk)
      mir_out && mir_first_read_qq |-> pready && !pslverr && prdata == AYB_ID_VALUE);

endmodule

module ayb_cov_mirror_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ing_beat_valid_s1,
    input logic       pst_valid_s6,
    input logic       sol_cov_rd_en,
    input logic [5:0] sol_cov_rd_row,
    input logic       cov_rd_valid,
    input logic       cov_win_start,
    input logic       cov_win_ready,
    input logic       cov_ram_ce,
    input logic       cov_ram_we,
    input logic [5:0] cov_ram_addr,
    input logic       cov_pass_rd_p2
);

  logic [4:0] mir_valid_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mir_valid_line <= '0;
    else mir_valid_line <= {mir_valid_line[3:0], ing_beat_valid_s1};
  end

  a_presteer_delay :
  assert property (@(posedge clk) disable iff (!rst_n) pst_valid_s6 == mir_valid_line[4]);

  // NO WRITE-BACK BEFORE RELEASE
  a_no_write_back_handed_over :
  assert property (@(posedge clk) disable iff (!rst_n) cov_win_ready |-> !cov_ram_we && !cov_pass_rd_p2);

  a_no_start_handed_over :
  assert property (@(posedge clk) disable iff (!rst_n) cov_win_start |-> !$past(cov_win_ready));

  // ONE ANSWER PER ROW REQUEST
  // A reset drops the requests in flight, so they are counted in a line that
  // is reset with the unit rather than with $past.
  logic [1:0] mir_answer_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) mir_answer_line <= '0;
    else mir_answer_line <= {mir_answer_line[0], sol_cov_rd_en && cov_win_ready};
  end

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) cov_rd_valid == mir_answer_line[1]);

  a_row_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      sol_cov_rd_en && cov_win_ready |=> cov_ram_ce && !cov_ram_we && cov_ram_addr == $past(
      sol_cov_rd_row
  ));

endmodule

bind ayb_wbank ayb_wbank_mirror_chk u_formal_mirror (
    .clk(clk),
    .rst_n(rst_n),
    .ing_beat_valid_s1(ing_beat_valid_s1),
    .reg_beam_adaptive(reg_beam_adaptive),
    .reg_swap_offset(reg_swap_offset),
    .reg_abort(reg_abort),
    .reg_wb_sel(reg_wb_sel),
    .reg_wb_write(reg_wb_write),
    .reg_wb_addr(reg_wb_addr),
    .reg_wb_wdata(reg_wb_wdata),
    .reg_wb_strb(reg_wb_strb),
    .wb_reg_ready(wb_reg_ready),
    .wb_reg_err(wb_reg_err),
    .cov_win_end_s2(cov_win_end_s2),
    .sol_wb_we(sol_wb_we),
    .sol_wb_beam(sol_wb_beam),
    .sol_wb_done(sol_wb_done),
    .wb_count(wb_count),
    .wb_tag_s2(wb_tag_s2),
    .wb_tag_s3(wb_tag_s3),
    .wb_tag_s4(wb_tag_s4),
    .wb_tag_s5(wb_tag_s5),
    .wb_live(wb_live),
    .wb_armed(wb_armed),
    .wb_auto_pending(wb_auto_pending),
    .wb_swap_evt(wb_swap_evt),
    .wb_late_evt(wb_late_evt),
    .bank_we({
      g_beam[1].g_bank[1].u_store.wb_weight_we || g_beam[1].g_bank[1].u_store.wb_scale_we ||
          g_beam[1].g_bank[1].u_store.wb_ttd_we,
      g_beam[1].g_bank[0].u_store.wb_weight_we || g_beam[1].g_bank[0].u_store.wb_scale_we ||
          g_beam[1].g_bank[0].u_store.wb_ttd_we,
      g_beam[0].g_bank[1].u_store.wb_weight_we || g_beam[0].g_bank[1].u_store.wb_scale_we ||
          g_beam[0].g_bank[1].u_store.wb_ttd_we,
      g_beam[0].g_bank[0].u_store.wb_weight_we || g_beam[0].g_bank[0].u_store.wb_scale_we ||
          g_beam[0].g_bank[0].u_store.wb_ttd_we
    })
);

bind ayb_cfg_store ayb_cfg_store_mirror_chk u_formal_mirror (
    .clk(clk),
    .rst_n(rst_n),
    .reg_sol_sel(reg_sol_sel),
    .reg_sol_write(reg_sol_write),
    .reg_sol_addr(reg_sol_addr),
    .reg_sol_wdata(reg_sol_wdata),
    .reg_sol_strb(reg_sol_strb),
    .cfg_reg_ready(cfg_reg_ready),
    .cfg_reg_err(cfg_reg_err),
    .eng_idle(eng_idle),
    .cfg_apply_req(cfg_apply_req),
    .cfg_apply_done(cfg_apply_done),
    .cfg_rd_en(cfg_rd_en),
    .cfg_rd_beam(cfg_rd_beam),
    .cfg_rd_sel(cfg_rd_sel),
    .cfg_k(cfg_k),
    .cfg_f(cfg_f),
    .cfg_ttd(cfg_ttd),
    .cfg_shift(cfg_shift),
    .cfg_qexp(cfg_qexp),
    .cfg_commit_busy(cfg_commit_busy),
    .cfg_commit_evt(cfg_commit_evt),
    .init_active(init_active),
    .copy_busy({
      g_beam[1].copy_start || g_beam[1].copy_active_q,
      g_beam[0].copy_start || g_beam[0].copy_active_q
    }),
    .pend_flops({
      g_beam[1].pend_f_flat,
      g_beam[1].pend_ttd_q,
      g_beam[1].pend_shift_q,
      g_beam[1].pend_qexp_q,
      g_beam[1].pend_k_q,
      g_beam[0].pend_f_flat,
      g_beam[0].pend_ttd_q,
      g_beam[0].pend_shift_q,
      g_beam[0].pend_qexp_q,
      g_beam[0].pend_k_q
    }),
    .pend_qw({g_beam[1].pend_qw_flat, g_beam[0].pend_qw_flat}),
    .cmt_qw({g_beam[1].cmt_qw_flat, g_beam[0].cmt_qw_flat})
);

bind ayb_regs ayb_regs_mirror_chk u_formal_mirror (
    .clk(clk),
    .rst_n(rst_n),
    .psel(psel),
    .penable(penable),
    .pwrite(pwrite),
    .paddr(paddr),
    .pwdata(pwdata),
    .pstrb(pstrb),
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

bind ayb_top ayb_reset_mirror_chk u_formal_reset_mirror (
    .clk    (clk),
    .rst_n  (rst_n),
    .psel   (psel),
    .penable(penable),
    .pwrite (pwrite),
    .paddr  (paddr),
    .prdata (prdata),
    .pready (pready),
    .pslverr(pslverr)
);

bind ayb_cov ayb_cov_mirror_chk u_formal_mirror (
    .clk              (clk),
    .rst_n            (rst_n),
    .ing_beat_valid_s1(ing_beat_valid_s1),
    .pst_valid_s6     (pst_valid_s6),
    .sol_cov_rd_en    (sol_cov_rd_en),
    .sol_cov_rd_row   (sol_cov_rd_row),
    .cov_rd_valid     (cov_rd_valid),
    .cov_win_start    (cov_win_start),
    .cov_win_ready    (cov_win_ready),
    .cov_ram_ce       (cov_ram_ce),
    .cov_ram_we       (cov_ram_we),
    .cov_ram_addr     (cov_ram_addr),
    .cov_pass_rd_p2   (cov_pass_rd_p2)
);
