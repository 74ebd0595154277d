// Weight bank: sample counter, double-buffered banks per beam and their host port.
module ayb_wbank (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          ing_beat_valid_s1,
    input  wire [   1:0] reg_beam_enable,
    input  wire [   1:0] reg_beam_adaptive,
    input  wire [  14:0] reg_swap_offset,
    input  wire          reg_abort,
    // HOST PORT
    input  wire          reg_wb_sel,
    input  wire          reg_wb_write,
    // Waiver: address bits 1:0 are ignored, as on APB.
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  15:0] reg_wb_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  31:0] reg_wb_wdata,
    input  wire [   3:0] reg_wb_strb,
    output wire          wb_reg_ready,
    output wire          wb_reg_err,
    output wire [  31:0] wb_reg_rdata,
    // ADAPTIVE ENGINE
    input  wire          cov_win_end_s2,
    input  wire          sol_wb_we,
    input  wire          sol_wb_beam,
    input  wire          sol_wb_meta,
    input  wire [   5:0] sol_wb_addr,
    input  wire [  31:0] sol_wb_wdata,
    input  wire [  63:0] sol_wb_ttd,
    input  wire [   1:0] sol_wb_done,
    output wire [   1:0] wb_sol_hold,
    // STREAM
    output reg  [  47:0] wb_count,
    output reg  [   3:0] wb_tag_s5,
    output reg  [   1:0] wb_bvalid_s5,
    output wire [ 255:0] wb_ttd,
    output wire [8191:0] wb_weights,
    output wire [  47:0] wb_scale,
    // STATUS AND EVENTS
    output wire [   1:0] wb_live,
    output wire [   1:0] wb_armed,
    output wire [   1:0] wb_auto_pending,
    output wire [   1:0] wb_shadow_busy,
    output wire [   1:0] wb_swap_evt,
    output wire [   1:0] wb_late_evt,
    output wire [   1:0] wb_discard_evt,
    output wire [   1:0] wb_arm_cancel_evt
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_W = AYB_CNT_W / 2;
  localparam integer HOLD_W = AYB_CNT_W - AYB_APB_DATA_W;  // COUNTER_HI and ARM_HI
  localparam integer SCALE_W = AYB_SHIFT_W + AYB_EXP_W;
  localparam integer BANK_TTD_W = AYB_NUM_ELEM * AYB_TTD_W;
  localparam integer BANK_W = AYB_NUM_DOF * AYB_CPLX_W;
  localparam integer TAG_W = AYB_NUM_BEAM * AYB_NUM_LANE;
  localparam integer BLOCK_LSB = 12;  // beam block b + 1 in address bits 15:12
  localparam integer WINDOW_LSB = 8;
  localparam integer WORD_LSB = 2;
  localparam [3:0] BLOCK_BEAM0 = 4'd1;
  localparam [3:0] BLOCK_BEAM1 = 4'd2;
  localparam [AYB_CNT_W-1:0] COUNT_STEP = 2;

  // HOST DECODE
  wire [3:0] wb_block = reg_wb_addr[AYB_APB_ADDR_W-1:BLOCK_LSB];
  wire [BLOCK_LSB-1:WORD_LSB] wb_offset = reg_wb_addr[BLOCK_LSB-1:WORD_LSB];
  wire [3:0] wb_window = reg_wb_addr[BLOCK_LSB-1:WINDOW_LSB];
  wire [AYB_DOF_W-1:0] wb_word = reg_wb_addr[WINDOW_LSB-1:WORD_LSB];
  wire wb_in_beam = wb_block == BLOCK_BEAM0 || wb_block == BLOCK_BEAM1;
  wire wb_beam = wb_block == BLOCK_BEAM1;

  wire wb_hit_count_lo = reg_wb_addr[AYB_APB_ADDR_W-1:WORD_LSB] ==
      AYB_REG_COUNTER_LO[AYB_APB_ADDR_W-1:WORD_LSB];
  wire wb_hit_count_hi = reg_wb_addr[AYB_APB_ADDR_W-1:WORD_LSB] ==
      AYB_REG_COUNTER_HI[AYB_APB_ADDR_W-1:WORD_LSB];
  wire wb_hit_arm_lo = wb_in_beam && wb_offset == AYB_BEAM_ARM_LO[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_arm_hi = wb_in_beam && wb_offset == AYB_BEAM_ARM_HI[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_sh_scale = wb_in_beam && wb_offset == AYB_BEAM_SHADOW_SCALE[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_sh_ttd_lo = wb_in_beam && wb_offset == AYB_BEAM_SHADOW_TTD_LO[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_sh_ttd_hi = wb_in_beam && wb_offset == AYB_BEAM_SHADOW_TTD_HI[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_lv_scale = wb_in_beam && wb_offset == AYB_BEAM_LIVE_SCALE[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_lv_ttd_lo = wb_in_beam && wb_offset == AYB_BEAM_LIVE_TTD_LO[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_lv_ttd_hi = wb_in_beam && wb_offset == AYB_BEAM_LIVE_TTD_HI[BLOCK_LSB-1:WORD_LSB];
  wire wb_hit_sh_w = wb_in_beam && wb_window == AYB_BEAM_SHADOW_W[BLOCK_LSB-1:WINDOW_LSB];
  wire wb_hit_lv_w = wb_in_beam && wb_window == AYB_BEAM_LIVE_W[BLOCK_LSB-1:WINDOW_LSB];

  wire wb_hit_shadow = wb_hit_sh_scale || wb_hit_sh_ttd_lo || wb_hit_sh_ttd_hi || wb_hit_sh_w;
  wire wb_hit_live = wb_hit_lv_scale || wb_hit_lv_ttd_lo || wb_hit_lv_ttd_hi || wb_hit_lv_w;
  wire wb_hit_scale = wb_hit_sh_scale || wb_hit_lv_scale;
  wire wb_hit_ttd = wb_hit_sh_ttd_lo || wb_hit_sh_ttd_hi || wb_hit_lv_ttd_lo || wb_hit_lv_ttd_hi;
  wire wb_ttd_half = wb_hit_sh_ttd_hi || wb_hit_lv_ttd_hi;
  wire wb_mapped = wb_hit_count_lo || wb_hit_count_hi || wb_hit_arm_lo || wb_hit_arm_hi ||
      wb_hit_shadow || wb_hit_live;

  // REFUSAL AND HOLD
  // Address, read-only and ownership checks come first. A write with no strobe
  // is then neither an error nor held, and a command needs all four strobes.
  wire wb_strb_none = reg_wb_strb == 4'b0000;
  wire wb_strb_full = reg_wb_strb == 4'b1111;
  wire wb_adaptive = reg_beam_adaptive[wb_beam];
  wire wb_write_err = !wb_mapped || wb_hit_live || (wb_hit_shadow && wb_adaptive) ||
      (!wb_strb_none && (
      ((wb_hit_count_lo || wb_hit_arm_lo) && !wb_strb_full) ||
      (wb_hit_count_lo && reg_wb_wdata[0]) ||
      (wb_hit_arm_lo && wb_adaptive)));
  wire wb_err = reg_wb_write ? wb_write_err : !wb_mapped;
  wire wb_hold = reg_wb_sel && reg_wb_write && wb_hit_shadow && !wb_strb_none &&
      !wb_adaptive && wb_shadow_busy[wb_beam];

  assign wb_reg_ready = !wb_hold;
  assign wb_reg_err   = wb_err;

  wire wb_accept = reg_wb_sel && !wb_hold && !wb_err;
  wire wb_host_we = wb_accept && reg_wb_write && !wb_strb_none;
  wire wb_host_rd = wb_accept && !reg_wb_write;
  wire [AYB_APB_DATA_W-1:0] wb_host_mask = {
    {8{reg_wb_strb[3]}}, {8{reg_wb_strb[2]}}, {8{reg_wb_strb[1]}}, {8{reg_wb_strb[0]}}
  };

  // SAMPLE COUNTER
  // The +2 step is split at bit 24 with the upper half incremented beside it,
  // so neither carry chain exceeds 24 bits.
  reg [HOLD_W-1:0] wb_count_hold;
  reg [HOLD_W-1:0] wb_count_latch;

  wire wb_count_wrap = &wb_count[HALF_W-1:1];
  wire [HALF_W-1:0] wb_count_lo_next = wb_count[HALF_W-1:0] + COUNT_STEP[HALF_W-1:0];
  wire [HALF_W-1:0] wb_count_hi_inc = wb_count[AYB_CNT_W-1:HALF_W] + 1'b1;
  wire [AYB_CNT_W-1:0] wb_count_next = {
    wb_count_wrap ? wb_count_hi_inc : wb_count[AYB_CNT_W-1:HALF_W], wb_count_lo_next
  };
  wire wb_preset = wb_host_we && wb_hit_count_lo;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_count <= {AYB_CNT_W{1'b0}};
    end else if (wb_preset) begin
      wb_count <= {wb_count_hold, reg_wb_wdata};
    end else if (ing_beat_valid_s1) begin
      wb_count <= wb_count_next;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_count_hold  <= {HOLD_W{1'b0}};
      wb_count_latch <= {HOLD_W{1'b0}};
    end else begin
      if (wb_host_we && wb_hit_count_hi) begin
        wb_count_hold <= (wb_count_hold & ~wb_host_mask[HOLD_W-1:0]) |
            (reg_wb_wdata[HOLD_W-1:0] & wb_host_mask[HOLD_W-1:0]);
      end
      if (wb_host_rd && wb_hit_count_lo) begin
        wb_count_latch <= wb_count[AYB_CNT_W-1:AYB_APB_DATA_W];
      end
    end
  end

  // PER BEAM
  wire [AYB_NUM_BEAM*AYB_CNT_W-1:0] wb_arm_index;
  wire [   AYB_NUM_BEAM*HOLD_W-1:0] wb_arm_hold_all;
  wire [          AYB_NUM_BEAM-1:0] wb_engine_open;
  wire [                 TAG_W-1:0] wb_tag_s2;
  wire [          AYB_NUM_BEAM-1:0] wb_bvalid_s2;

  genvar b;
  genvar k;
  generate
    for (b = 0; b < AYB_NUM_BEAM; b = b + 1) begin : g_beam
      wire wb_this = wb_beam == b;
      reg [HOLD_W-1:0] wb_arm_hold;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wb_arm_hold <= {HOLD_W{1'b0}};
        end else if (wb_host_we && wb_hit_arm_hi && wb_this) begin
          wb_arm_hold <= (wb_arm_hold & ~wb_host_mask[HOLD_W-1:0]) |
              (reg_wb_wdata[HOLD_W-1:0] & wb_host_mask[HOLD_W-1:0]);
        end
      end

      assign wb_arm_hold_all[HOLD_W*b+:HOLD_W] = wb_arm_hold;

      ayb_wbank_sched u_sched (
          .clk              (clk),
          .rst_n            (rst_n),
          .ing_beat_valid_s1(ing_beat_valid_s1),
          .wb_count         (wb_count),
          .reg_enable       (reg_beam_enable[b]),
          .reg_adaptive     (reg_beam_adaptive[b]),
          .reg_swap_offset  (reg_swap_offset),
          .reg_abort        (reg_abort),
          .cov_win_end_s2   (cov_win_end_s2),
          .sol_done         (sol_wb_done[b]),
          .wb_arm_we        (wb_host_we && wb_hit_arm_lo && wb_this),
          .wb_arm_wdata     ({wb_arm_hold, reg_wb_wdata}),
          .wb_arm_index     (wb_arm_index[AYB_CNT_W*b+:AYB_CNT_W]),
          .wb_live          (wb_live[b]),
          .wb_armed         (wb_armed[b]),
          .wb_auto_pending  (wb_auto_pending[b]),
          .wb_busy          (wb_shadow_busy[b]),
          .wb_engine_open   (wb_engine_open[b]),
          .wb_tag_s2        (wb_tag_s2[AYB_NUM_LANE*b+:AYB_NUM_LANE]),
          .wb_bvalid_s2     (wb_bvalid_s2[b]),
          .wb_swap_evt      (wb_swap_evt[b]),
          .wb_late_evt      (wb_late_evt[b]),
          .wb_discard_evt   (wb_discard_evt[b]),
          .wb_arm_cancel_evt(wb_arm_cancel_evt[b])
      );

      // Shadow write port. The host owns a manual beam and the engine an
      // adaptive one, so at most one of them writes a beam in a cycle. An engine
      // write into a held shadow breaks the solver's side of the hold and is
      // dropped, so no sample in flight sees its bank change.
      wire wb_host_beam_we = wb_host_we && wb_hit_shadow && wb_this;
      wire wb_eng_beam_we = sol_wb_we && sol_wb_beam == b && wb_engine_open[b] &&
          !wb_shadow_busy[b];

      wire wb_weight_we = (wb_host_beam_we && wb_hit_sh_w) || (wb_eng_beam_we && !sol_wb_meta);
      wire wb_scale_we = (wb_host_beam_we && wb_hit_sh_scale) || (wb_eng_beam_we && sol_wb_meta);
      wire wb_ttd_we = (wb_host_beam_we && (wb_hit_sh_ttd_lo || wb_hit_sh_ttd_hi)) ||
          (wb_eng_beam_we && sol_wb_meta);

      wire [AYB_DOF_W-1:0] wb_weight_addr = wb_host_beam_we ? wb_word : sol_wb_addr;
      wire [AYB_CPLX_W-1:0] wb_weight_data = wb_host_beam_we ? reg_wb_wdata : sol_wb_wdata;
      wire [AYB_CPLX_W-1:0] wb_weight_mask = wb_host_beam_we ? wb_host_mask : {AYB_CPLX_W{1'b1}};

      wire [SCALE_W-1:0] wb_host_scale = {
        reg_wb_wdata[AYB_SCALE_SHIFT_LSB+:AYB_SHIFT_W], reg_wb_wdata[AYB_SCALE_EXP_LSB+:AYB_EXP_W]
      };
      wire [SCALE_W-1:0] wb_host_scale_mask = {
        {AYB_SHIFT_W{reg_wb_strb[AYB_SCALE_SHIFT_LSB/8]}},
        {AYB_EXP_W{reg_wb_strb[AYB_SCALE_EXP_LSB/8]}}
      };
      wire [SCALE_W-1:0] wb_scale_data = wb_host_beam_we ? wb_host_scale : sol_wb_wdata[SCALE_W-1:0];
      wire [SCALE_W-1:0] wb_scale_mask = wb_host_beam_we ? wb_host_scale_mask : {SCALE_W{1'b1}};

      wire [BANK_TTD_W-1:0] wb_host_ttd = {reg_wb_wdata, reg_wb_wdata};
      wire [BANK_TTD_W-1:0] wb_host_ttd_mask = wb_hit_sh_ttd_hi ?
          {wb_host_mask, {AYB_APB_DATA_W{1'b0}}} : {{AYB_APB_DATA_W{1'b0}}, wb_host_mask};
      wire [BANK_TTD_W-1:0] wb_ttd_data = wb_host_beam_we ? wb_host_ttd : sol_wb_ttd;
      wire [BANK_TTD_W-1:0] wb_ttd_mask = wb_host_beam_we ? wb_host_ttd_mask : {BANK_TTD_W{1'b1}};

      // banks, the shadow is the one not live
      for (k = 0; k < 2; k = k + 1) begin : g_bank
        localparam integer SLOT = 2 * b + k;
        wire wb_is_shadow = wb_live[b] != k;

        ayb_wbank_store u_store (
            .clk           (clk),
            .rst_n         (rst_n),
            .wb_weight_we  (wb_is_shadow && wb_weight_we),
            .wb_weight_addr(wb_weight_addr),
            .wb_weight_data(wb_weight_data),
            .wb_weight_mask(wb_weight_mask),
            .wb_scale_we   (wb_is_shadow && wb_scale_we),
            .wb_scale_data (wb_scale_data),
            .wb_scale_mask (wb_scale_mask),
            .wb_ttd_we     (wb_is_shadow && wb_ttd_we),
            .wb_ttd_data   (wb_ttd_data),
            .wb_ttd_mask   (wb_ttd_mask),
            .wb_weights    (wb_weights[BANK_W*SLOT+:BANK_W]),
            .wb_scale      (wb_scale[SCALE_W*SLOT+:SCALE_W]),
            .wb_ttd        (wb_ttd[BANK_TTD_W*SLOT+:BANK_TTD_W])
        );
      end
    end
  endgenerate

  assign wb_sol_hold = wb_shadow_busy;

  // TAG PIPELINE
  reg [TAG_W-1:0] wb_tag_s3;
  reg [TAG_W-1:0] wb_tag_s4;
  reg [AYB_NUM_BEAM-1:0] wb_bvalid_s3;
  reg [AYB_NUM_BEAM-1:0] wb_bvalid_s4;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_tag_s3    <= {TAG_W{1'b0}};
      wb_tag_s4    <= {TAG_W{1'b0}};
      wb_tag_s5    <= {TAG_W{1'b0}};
      wb_bvalid_s3 <= {AYB_NUM_BEAM{1'b0}};
      wb_bvalid_s4 <= {AYB_NUM_BEAM{1'b0}};
      wb_bvalid_s5 <= {AYB_NUM_BEAM{1'b0}};
    end else begin
      wb_tag_s3    <= wb_tag_s2;
      wb_tag_s4    <= wb_tag_s3;
      wb_tag_s5    <= wb_tag_s4;
      wb_bvalid_s3 <= wb_bvalid_s2;
      wb_bvalid_s4 <= wb_bvalid_s3;
      wb_bvalid_s5 <= wb_bvalid_s4;
    end
  end

  // HOST READ
  wire wb_rd_bank = wb_live[wb_beam] ^ !wb_hit_live;
  wire [AYB_CPLX_W-1:0] wb_rd_weight = wb_weights[{wb_beam, wb_rd_bank, wb_word, 5'd0}+:AYB_CPLX_W];
  wire [SCALE_W-1:0] wb_rd_scale = wb_scale[SCALE_W*{wb_beam, wb_rd_bank}+:SCALE_W];
  wire [AYB_APB_DATA_W-1:0] wb_rd_ttd = wb_ttd[{
    wb_beam, wb_rd_bank, wb_ttd_half, 5'd0
  }+:AYB_APB_DATA_W];
  wire [AYB_APB_DATA_W-1:0] wb_rd_arm = wb_arm_index[AYB_CNT_W*wb_beam+:AYB_APB_DATA_W];
  wire [HOLD_W-1:0] wb_rd_arm_hold = wb_arm_hold_all[HOLD_W*wb_beam+:HOLD_W];

  reg [AYB_APB_DATA_W-1:0] wb_rd_data;

  always @(*) begin
    wb_rd_data = {AYB_APB_DATA_W{1'b0}};
    if (wb_hit_count_lo) begin
      wb_rd_data = wb_count[AYB_APB_DATA_W-1:0];
    end
    if (wb_hit_count_hi) begin
      wb_rd_data[HOLD_W-1:0] = wb_count_latch;
    end
    if (wb_hit_arm_lo) begin
      wb_rd_data = wb_rd_arm;
    end
    if (wb_hit_arm_hi) begin
      wb_rd_data[HOLD_W-1:0] = wb_rd_arm_hold;
    end
    if (wb_hit_scale) begin
      wb_rd_data[AYB_SCALE_EXP_LSB+:AYB_EXP_W] = wb_rd_scale[AYB_EXP_W-1:0];
      wb_rd_data[AYB_SCALE_SHIFT_LSB+:AYB_SHIFT_W] = wb_rd_scale[SCALE_W-1:AYB_EXP_W];
    end
    if (wb_hit_ttd) begin
      wb_rd_data = wb_rd_ttd;
    end
    if (wb_hit_sh_w || wb_hit_lv_w) begin
      wb_rd_data = wb_rd_weight;
    end
  end

  // The register file takes the read data a cycle after the access, so the
  // 256-word mux ends in a flop here and not at the APB port.
  reg [AYB_APB_DATA_W-1:0] wb_rd_data_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_rd_data_q <= {AYB_APB_DATA_W{1'b0}};
    end else if (wb_host_rd) begin
      wb_rd_data_q <= wb_rd_data;
    end
  end

  assign wb_reg_rdata = wb_rd_data_q;

endmodule
