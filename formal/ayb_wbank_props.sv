// Formal properties of the weight bank: bank references, shadow ownership and swap schedule.
module ayb_wbank_props (
    input wire        clk,
    input wire        rst_n,
    input wire        ing_beat_valid_s1,
    input wire [ 1:0] reg_beam_adaptive,
    input wire [14:0] reg_swap_offset,
    input wire        reg_abort,
    input wire        reg_wb_sel,
    input wire        reg_wb_write,
    input wire [15:0] reg_wb_addr,
    input wire [31:0] reg_wb_wdata,
    input wire [ 3:0] reg_wb_strb,
    input wire        wb_reg_ready,
    input wire        wb_reg_err,
    input wire        cov_win_end_s2,
    input wire        sol_wb_we,
    input wire        sol_wb_beam,
    input wire [ 1:0] sol_wb_done,
    input wire [47:0] wb_count,
    input wire [ 3:0] wb_tag_s2,
    input wire [ 3:0] wb_tag_s3,
    input wire [ 3:0] wb_tag_s4,
    input wire [ 3:0] wb_tag_s5,
    input wire [ 3:0] bank_we,            // slot 2 b + k, any field
    input wire [33:0] sched_remain,       // beam b at 17 b
    input wire [ 1:0] sched_result,
    input wire [95:0] sched_arm_index,
    input wire [31:0] sched_arm_hold,
    input wire [ 1:0] wb_live,
    input wire [ 1:0] wb_armed,
    input wire [ 1:0] wb_auto_pending,
    input wire [ 1:0] wb_swap_evt,
    input wire [ 1:0] wb_late_evt
);

  `include "ayb_params.vh"
  `include "ayb_regmap.vh"

  localparam integer HOLD_W = AYB_CNT_W - AYB_APB_DATA_W;
  localparam integer DIST_W = AYB_SWAP_OFFSET_W + 2;
  localparam [DIST_W-1:0] DIST_MAX = {DIST_W{1'b1}};
  localparam [DIST_W-1:0] BEAT_SAMPLES = 2;

  // RESET
  // Reset is asserted in the first cycle and free after that. The model below
  // is reset with the unit, so every check holds from the first cycle out of
  // reset.
  reg f_init = 1'b1;

  always @(posedge clk) begin
    f_init <= 1'b0;
  end

  always @(*) begin
    if (f_init) begin
      assume (!rst_n);
    end
  end

  // ENVIRONMENT
  // The window-end pulse follows the valid beat that carried the last snapshot.
  reg f_beat_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_beat_q <= 1'b0;
    end else begin
      f_beat_q <= ing_beat_valid_s1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      assume (!cov_win_end_s2 || f_beat_q);
    end
  end

  always @(*) begin
    assume (reg_swap_offset <= AYB_SWAP_OFFSET_MAX);
  end

  // HOST DECODE
  wire [3:0] f_block = reg_wb_addr[15:12];
  wire [15:0] f_off = {4'd0, reg_wb_addr[11:2], 2'b00};
  wire f_in_beam = f_block == 4'd1 || f_block == 4'd2;
  wire f_beam = f_block == 4'd2;
  wire f_off_shadow = f_off == AYB_BEAM_SHADOW_SCALE || f_off == AYB_BEAM_SHADOW_TTD_LO ||
      f_off == AYB_BEAM_SHADOW_TTD_HI ||
      (f_off >= AYB_BEAM_SHADOW_W && f_off < AYB_BEAM_LIVE_W);
  wire f_done = reg_wb_sel && wb_reg_ready && !wb_reg_err;
  wire f_wr = f_done && reg_wb_write && reg_wb_strb != 4'b0000;

  reg [1:0] f_shadow_req;
  reg [1:0] f_host_we;
  reg [1:0] f_eng_we;
  reg [1:0] f_arm_we;
  reg [1:0] f_hold_we;

  integer b;
  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      f_shadow_req[b] = reg_wb_sel && reg_wb_write && f_in_beam && f_beam == b && f_off_shadow;
      f_host_we[b] = f_wr && f_in_beam && f_beam == b && f_off_shadow;
      f_eng_we[b] = sol_wb_we && sol_wb_beam == b;
      f_arm_we[b] = f_wr && reg_wb_strb == 4'b1111 && f_in_beam && f_beam == b &&
          f_off == AYB_BEAM_ARM_LO;
      f_hold_we[b] = f_wr && f_in_beam && f_beam == b && f_off == AYB_BEAM_ARM_HI;
    end
  end

  // TAGS IN STAGES 6 TO 8
  reg [3:0] f_tag_s6;
  reg [3:0] f_tag_s7;
  reg [3:0] f_tag_s8;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_tag_s6 <= 4'd0;
      f_tag_s7 <= 4'd0;
      f_tag_s8 <= 4'd0;
    end else begin
      f_tag_s6 <= wb_tag_s5;
      f_tag_s7 <= f_tag_s6;
      f_tag_s8 <= f_tag_s7;
    end
  end

  wire [27:0] f_tags = {wb_tag_s2, wb_tag_s3, wb_tag_s4, wb_tag_s5, f_tag_s6, f_tag_s7, f_tag_s8};
  wire [13:0] f_tags0 = {
    f_tags[25:24],
    f_tags[21:20],
    f_tags[17:16],
    f_tags[13:12],
    f_tags[9:8],
    f_tags[5:4],
    f_tags[1:0]
  };
  wire [13:0] f_tags1 = {
    f_tags[27:26],
    f_tags[23:22],
    f_tags[19:18],
    f_tags[15:14],
    f_tags[11:10],
    f_tags[7:6],
    f_tags[3:2]
  };
  wire [3:0] f_referenced = {|f_tags1, !(&f_tags1), |f_tags0, !(&f_tags0)};

  // SWAP MODEL
  // Manual beams swap at the first sample at or past the armed index in the
  // modular sense. Adaptive beams swap at the offset from the window end once
  // the done pulse has come, in the cycle that the beat is in s1 or earlier, or
  // at the next valid beat if that point has passed.
  reg [1:0] f_armed;
  reg [2*AYB_CNT_W-1:0] f_arm_index;
  reg [2*HOLD_W-1:0] f_arm_hold;
  reg [1:0] f_pending;
  reg [1:0] f_result;
  reg [2*DIST_W-1:0] f_dist;
  reg [2*DIST_W-1:0] f_offset;

  reg [1:0] f_swap;
  reg [1:0] f_swap_lane1;
  reg [1:0] f_late;
  reg [1:0] f_manual_swap;
  reg [1:0] f_auto_swap;
  reg [AYB_CNT_W-1:0] f_lag0;
  reg [AYB_CNT_W-1:0] f_lag1;
  reg [DIST_W-1:0] f_here;
  reg f_manual_go;
  reg f_auto_go;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      f_lag0 = wb_count - f_arm_index[AYB_CNT_W*b+:AYB_CNT_W];
      f_lag1 = wb_count + 48'd1 - f_arm_index[AYB_CNT_W*b+:AYB_CNT_W];
      f_manual_go = ing_beat_valid_s1 && f_armed[b] && !reg_beam_adaptive[b];
      f_here = cov_win_end_s2 ? BEAT_SAMPLES : f_dist[DIST_W*b+:DIST_W];
      f_auto_go = ing_beat_valid_s1 && f_pending[b] && (f_result[b] || sol_wb_done[b]) &&
          reg_beam_adaptive[b] && !reg_abort && !cov_win_end_s2;
      f_manual_swap[b] = f_manual_go && (!f_lag0[AYB_CNT_W-1] || !f_lag1[AYB_CNT_W-1]);
      f_auto_swap[b] = f_auto_go && (f_here >= f_offset[DIST_W*b+:DIST_W] ||
          {1'b0, f_here} + 1'b1 == {1'b0, f_offset[DIST_W*b+:DIST_W]});
      f_swap[b] = f_manual_swap[b] || f_auto_swap[b];
      f_swap_lane1[b] = (f_manual_go && f_lag0[AYB_CNT_W-1] && !f_lag1[AYB_CNT_W-1]) ||
          (f_auto_go && {1'b0, f_here} + 1'b1 == {1'b0, f_offset[DIST_W*b+:DIST_W]});
      f_late[b] = (f_manual_go && !f_lag0[AYB_CNT_W-1] && f_lag0 != {AYB_CNT_W{1'b0}}) ||
          (f_auto_go && f_here > f_offset[DIST_W*b+:DIST_W]);
    end
  end

  reg [DIST_W-1:0] f_step;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_armed     <= 2'b00;
      f_arm_index <= {(2 * AYB_CNT_W) {1'b0}};
      f_arm_hold  <= {(2 * HOLD_W) {1'b0}};
      f_pending   <= 2'b00;
      f_result    <= 2'b00;
      f_dist      <= {(2 * DIST_W) {1'b0}};
      f_offset    <= {(2 * DIST_W) {1'b0}};
    end else begin
      for (b = 0; b < 2; b = b + 1) begin
        if (f_hold_we[b] && reg_wb_strb[0]) begin
          f_arm_hold[HOLD_W*b+:8] <= reg_wb_wdata[7:0];
        end
        if (f_hold_we[b] && reg_wb_strb[1]) begin
          f_arm_hold[HOLD_W*b+8+:8] <= reg_wb_wdata[15:8];
        end
        if (f_arm_we[b]) begin
          f_armed[b] <= 1'b1;
          f_arm_index[AYB_CNT_W*b+:AYB_CNT_W] <= {f_arm_hold[HOLD_W*b+:HOLD_W], reg_wb_wdata};
        end else if (f_manual_swap[b] || reg_beam_adaptive[b]) begin
          f_armed[b] <= 1'b0;
        end

        f_step = cov_win_end_s2 ? BEAT_SAMPLES : f_dist[DIST_W*b+:DIST_W];
        if (ing_beat_valid_s1 && f_step < DIST_MAX - BEAT_SAMPLES) begin
          f_step = f_step + BEAT_SAMPLES;
        end
        f_dist[DIST_W*b+:DIST_W] <= f_step;

        if (reg_abort || (f_pending[b] && !reg_beam_adaptive[b])) begin
          f_pending[b] <= 1'b0;
          f_result[b]  <= 1'b0;
        end else if (cov_win_end_s2 && reg_beam_adaptive[b]) begin
          f_pending[b] <= 1'b1;
          f_result[b] <= 1'b0;
          f_offset[DIST_W*b+:DIST_W] <= {2'b00, reg_swap_offset};
        end else if (f_auto_swap[b]) begin
          f_pending[b] <= 1'b0;
          f_result[b]  <= 1'b0;
        end else if (sol_wb_done[b] && f_pending[b]) begin
          f_result[b] <= 1'b1;
        end
      end
    end
  end

  // PREVIOUS CYCLE
  reg [1:0] f_swap_q;
  reg [1:0] f_swap_lane1_q;
  reg [1:0] f_late_q;
  reg [1:0] f_live_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_swap_q       <= 2'b00;
      f_swap_lane1_q <= 2'b00;
      f_late_q       <= 2'b00;
      f_live_q       <= 2'b00;
    end else begin
      f_swap_q       <= f_swap;
      f_swap_lane1_q <= f_swap_lane1;
      f_late_q       <= f_late;
      f_live_q       <= wb_live;
    end
  end

  // REFERENCED BANKS
  always @(posedge clk) begin
    if (rst_n) begin
      assert ((bank_we & f_referenced) == 4'b0000);
      assert ((bank_we & {wb_live[1], !wb_live[1], wb_live[0], !wb_live[0]}) == 4'b0000);
    end
  end

  // SHADOW OWNERSHIP
  wire [1:0] f_host_owns = ~reg_beam_adaptive;
  wire [1:0] f_engine_owns = reg_beam_adaptive & f_pending & {2{!reg_abort}};
  wire [1:0] f_writer = (f_host_we & f_host_owns) | (f_eng_we & f_engine_owns);

  always @(posedge clk) begin
    if (rst_n) begin
      assert ((bank_we & ~{f_writer[1], f_writer[1], f_writer[0], f_writer[0]}) == 4'b0000);
    end
    if (rst_n) begin
      assert ((f_shadow_req & reg_beam_adaptive & ~{2{wb_reg_ready && wb_reg_err}}) == 2'b00);
    end
  end

  // SWAP DECISIONS
  always @(posedge clk) begin
    if (rst_n) begin
      assert (wb_swap_evt == f_swap_q);
      assert (wb_late_evt == f_late_q);
      assert ((wb_live ^ f_live_q) == f_swap_q);
      assert ({wb_tag_s2[3], wb_tag_s2[1]} == wb_live);
      assert ({wb_tag_s2[2], wb_tag_s2[0]} == (wb_live ^ f_swap_lane1_q));
      assert (wb_armed == f_armed);
      assert (wb_auto_pending == f_pending);
      assert (sched_result == f_result);
      assert ((f_result & ~f_pending) == 2'b00);
      assert (!wb_count[0]);
      assert (sched_arm_hold == f_arm_hold);
      assert (!f_armed[0] || sched_arm_index[47:0] == f_arm_index[47:0]);
      assert (!f_armed[1] || sched_arm_index[95:48] == f_arm_index[95:48]);
    end
  end

  // INDUCTION HELPERS
  // The distance left to the automatic swap, as the scheduler keeps it, once
  // the window-end pulse has passed.
  reg [DIST_W-1:0] f_left;

  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      f_left = f_offset[DIST_W*b+:DIST_W] - f_dist[DIST_W*b+:DIST_W];
      if (rst_n) begin
        assert (f_offset[DIST_W*b+:DIST_W] <= AYB_SWAP_OFFSET_MAX);
      end
      if (rst_n && f_pending[b] && !cov_win_end_s2) begin
        if (f_dist[DIST_W*b+:DIST_W] <= f_offset[DIST_W*b+:DIST_W]) begin
          assert (sched_remain[DIST_W*b+:DIST_W] == f_left);
        end else begin
          assert (sched_remain[DIST_W*b+DIST_W-1]);
        end
      end
    end
  end

endmodule

bind ayb_wbank ayb_wbank_props u_formal_props (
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
    .bank_we({
      g_beam[1].g_bank[1].u_store.wb_weight_we || g_beam[1].g_bank[1].u_store.wb_scale_we ||
          g_beam[1].g_bank[1].u_store.wb_ttd_we,
      g_beam[1].g_bank[0].u_store.wb_weight_we || g_beam[1].g_bank[0].u_store.wb_scale_we ||
          g_beam[1].g_bank[0].u_store.wb_ttd_we,
      g_beam[0].g_bank[1].u_store.wb_weight_we || g_beam[0].g_bank[1].u_store.wb_scale_we ||
          g_beam[0].g_bank[1].u_store.wb_ttd_we,
      g_beam[0].g_bank[0].u_store.wb_weight_we || g_beam[0].g_bank[0].u_store.wb_scale_we ||
          g_beam[0].g_bank[0].u_store.wb_ttd_we
    }),
    .sched_remain({g_beam[1].u_sched.wb_remain, g_beam[0].u_sched.wb_remain}),
    .sched_result({g_beam[1].u_sched.wb_result_done, g_beam[0].u_sched.wb_result_done}),
    .sched_arm_index({g_beam[1].u_sched.wb_arm_index, g_beam[0].u_sched.wb_arm_index}),
    .sched_arm_hold({g_beam[1].wb_arm_hold, g_beam[0].wb_arm_hold}),
    .wb_live(wb_live),
    .wb_armed(wb_armed),
    .wb_auto_pending(wb_auto_pending),
    .wb_swap_evt(wb_swap_evt),
    .wb_late_evt(wb_late_evt)
);

// Formal top: the bank contents are left unobserved so that they drop out of the model.
module ayb_wbank_formal (
    input wire        clk,
    input wire        rst_n,
    input wire        ing_beat_valid_s1,
    input wire [ 1:0] reg_beam_enable,
    input wire [ 1:0] reg_beam_adaptive,
    input wire [14:0] reg_swap_offset,
    input wire        reg_abort,
    input wire        reg_wb_sel,
    input wire        reg_wb_write,
    input wire [15:0] reg_wb_addr,
    input wire [31:0] reg_wb_wdata,
    input wire [ 3:0] reg_wb_strb,
    input wire        cov_win_end_s2,
    input wire        sol_wb_we,
    input wire        sol_wb_beam,
    input wire        sol_wb_meta,
    input wire [ 5:0] sol_wb_addr,
    input wire [31:0] sol_wb_wdata,
    input wire [63:0] sol_wb_ttd,
    input wire [ 1:0] sol_wb_done
);

  ayb_wbank u_wbank (
      .clk              (clk),
      .rst_n            (rst_n),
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
      .wb_reg_ready     (),
      .wb_reg_err       (),
      .wb_reg_rdata     (),
      .cov_win_end_s2   (cov_win_end_s2),
      .sol_wb_we        (sol_wb_we),
      .sol_wb_beam      (sol_wb_beam),
      .sol_wb_meta      (sol_wb_meta),
      .sol_wb_addr      (sol_wb_addr),
      .sol_wb_wdata     (sol_wb_wdata),
      .sol_wb_ttd       (sol_wb_ttd),
      .sol_wb_done      (sol_wb_done),
      .wb_sol_hold      (),
      .wb_count         (),
      .wb_tag_s5        (),
      .wb_bvalid_s5     (),
      .wb_ttd           (),
      .wb_weights       (),
      .wb_scale         (),
      .wb_live          (),
      .wb_armed         (),
      .wb_auto_pending  (),
      .wb_shadow_busy   (),
      .wb_swap_evt      (),
      .wb_late_evt      (),
      .wb_discard_evt   (),
      .wb_arm_cancel_evt()
  );

endmodule
