// Swap scheduler of one beam: manual arm, automatic swap, bank tags and shadow hold.
module ayb_wbank_sched (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ing_beat_valid_s1,
    input  wire [47:0] wb_count,
    input  wire        reg_enable,
    input  wire        reg_adaptive,
    input  wire [14:0] reg_swap_offset,
    input  wire        reg_abort,
    input  wire        cov_win_end_s2,
    input  wire        sol_done,
    input  wire        wb_arm_we,          // accepted ARM_LO write
    input  wire [47:0] wb_arm_wdata,
    output reg  [47:0] wb_arm_index,
    output reg         wb_live,
    output reg         wb_armed,
    output reg         wb_auto_pending,
    output wire        wb_busy,
    output wire        wb_engine_open,
    output reg  [ 1:0] wb_tag_s2,
    output reg         wb_bvalid_s2,
    output reg         wb_swap_evt,
    output reg         wb_late_evt,
    output reg         wb_discard_evt,
    output reg         wb_arm_cancel_evt
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HALF_W = AYB_CNT_W / 2;
  localparam integer REM_W = AYB_SWAP_OFFSET_W + 2;  // signed, one sign and one spare bit
  localparam integer HOLD_LEN = AYB_STG_MUL - AYB_STG_TAG + 1;
  localparam [REM_W-1:0] BEAT_SAMPLES = 2;
  localparam [REM_W-1:0] TWO_BEAT_SAMPLES = 4;

  // MANUAL INDEX COMPARE
  // The sign of (count - index) mod 2^48 comes from a carry-select subtract in
  // 24-bit halves, so no carry chain in this stage is longer than 24 bits.
  wire [HALF_W:0] wb_diff_lo = {1'b0, wb_count[HALF_W-1:0]} - {1'b0, wb_arm_index[HALF_W-1:0]};
  wire [HALF_W-1:0] wb_diff_hi = wb_count[AYB_CNT_W-1:HALF_W] - wb_arm_index[AYB_CNT_W-1:HALF_W];
  wire [HALF_W-1:0] wb_diff_hi_borrow = wb_count[AYB_CNT_W-1:HALF_W] + ~wb_arm_index[AYB_CNT_W-1:HALF_W];
  wire wb_behind = wb_diff_lo[HALF_W] ? wb_diff_hi_borrow[HALF_W-1] : wb_diff_hi[HALF_W-1];
  wire wb_hit_lane0 = wb_count == wb_arm_index;
  wire wb_hit_lane1 = {wb_count[AYB_CNT_W-1:1], 1'b1} == wb_arm_index;

  // Lane 1 alone reaches the index only when the index is exactly lane 1.
  wire wb_manual_go = ing_beat_valid_s1 && wb_armed && !reg_adaptive;
  wire wb_manual_lane0 = wb_manual_go && !wb_behind;
  wire wb_manual_lane1 = wb_manual_go && wb_behind && wb_hit_lane1;
  wire wb_manual_late = wb_manual_lane0 && !wb_hit_lane0;

  // AUTOMATIC SWAP
  // wb_remain is the distance in samples from lane 0 of the beat in s1 to the
  // scheduled sample. The end pulse arrives when the window-end beat has already
  // left s1, so the load also counts the beat that sits in s1 beside the pulse.
  reg [REM_W-1:0] wb_remain;
  reg wb_result_done;

  wire [REM_W-1:0] wb_offset = {2'b00, reg_swap_offset};
  wire [REM_W-1:0] wb_remain_load = ing_beat_valid_s1 ? wb_offset - TWO_BEAT_SAMPLES : wb_offset - BEAT_SAMPLES;
  wire wb_remain_neg = wb_remain[REM_W-1];
  wire wb_remain_zero = wb_remain == {REM_W{1'b0}};
  wire wb_remain_one = wb_remain == {{(REM_W - 1) {1'b0}}, 1'b1};

  wire wb_end_take = cov_win_end_s2 && reg_adaptive && !reg_abort;
  wire wb_discard = wb_auto_pending && !reg_adaptive;
  // The done pulse comes a cycle after the last shadow write, when the beat that
  // was on the ports with that write sits in s1, so the pulse itself lets it swap.
  wire wb_auto_go = ing_beat_valid_s1 && wb_auto_pending && (wb_result_done || sol_done) &&
      reg_adaptive && !reg_abort && !cov_win_end_s2;
  wire wb_auto_lane0 = wb_auto_go && (wb_remain_zero || wb_remain_neg);
  wire wb_auto_lane1 = wb_auto_go && wb_remain_one;
  wire wb_auto_late = wb_auto_go && wb_remain_neg;

  // BANK DECISION
  wire wb_swap_lane0 = wb_manual_lane0 || wb_auto_lane0;
  wire wb_swap = wb_swap_lane0 || wb_manual_lane1 || wb_auto_lane1;
  wire wb_late = wb_manual_late || wb_auto_late;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_live      <= 1'b0;
      wb_tag_s2    <= 2'b00;
      wb_bvalid_s2 <= 1'b0;
      wb_swap_evt  <= 1'b0;
      wb_late_evt  <= 1'b0;
    end else begin
      wb_live      <= wb_live ^ wb_swap;
      wb_tag_s2    <= {wb_live ^ wb_swap, wb_live ^ wb_swap_lane0};
      wb_bvalid_s2 <= ing_beat_valid_s1 && reg_enable;
      wb_swap_evt  <= wb_swap;
      wb_late_evt  <= wb_late;
    end
  end

  // MANUAL ARM
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_armed          <= 1'b0;
      wb_arm_index      <= {AYB_CNT_W{1'b0}};
      wb_arm_cancel_evt <= 1'b0;
    end else begin
      if (wb_arm_we) begin
        wb_armed     <= 1'b1;
        wb_arm_index <= wb_arm_wdata;
      end else if (wb_manual_lane0 || wb_manual_lane1 || reg_adaptive) begin
        wb_armed <= 1'b0;
      end
      wb_arm_cancel_evt <= wb_armed && reg_adaptive;
    end
  end

  // AUTOMATIC SCHEDULE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_auto_pending <= 1'b0;
      wb_result_done  <= 1'b0;
      wb_remain       <= {REM_W{1'b0}};
      wb_discard_evt  <= 1'b0;
    end else begin
      if (reg_abort || wb_discard) begin
        wb_auto_pending <= 1'b0;
        wb_result_done  <= 1'b0;
      end else if (wb_end_take) begin
        wb_auto_pending <= 1'b1;
        wb_result_done  <= 1'b0;
        wb_remain       <= wb_remain_load;
      end else begin
        if (wb_auto_lane0 || wb_auto_lane1) begin
          wb_auto_pending <= 1'b0;
          wb_result_done  <= 1'b0;
        end else if (sol_done && wb_auto_pending) begin
          wb_result_done <= 1'b1;
        end
        if (wb_auto_pending && ing_beat_valid_s1 && !wb_remain_neg) begin
          wb_remain <= wb_remain - BEAT_SAMPLES;
        end
      end
      wb_discard_evt <= wb_discard;
    end
  end

  assign wb_engine_open = reg_adaptive && wb_auto_pending && !reg_abort;

  // SHADOW HOLD
  // The old live bank is held while the swap beat is in stages 2 to 8. After a
  // lane 0 swap its last sample left a cycle earlier, but both lanes release in
  // the same cycle.
  reg [HOLD_LEN-1:0] wb_hold_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wb_hold_pipe <= {HOLD_LEN{1'b0}};
    end else begin
      wb_hold_pipe <= {wb_hold_pipe[HOLD_LEN-2:0], wb_swap};
    end
  end

  assign wb_busy = |wb_hold_pipe;

endmodule
