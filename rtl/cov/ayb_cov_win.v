// Window starts, snapshot beats and window ends of the covariance estimator.
module ayb_cov_win (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        ing_beat_valid_s1,
    input  wire [47:0] wb_count,
    input  wire        reg_run,
    input  wire        reg_single,
    input  wire        reg_abort,
    input  wire [ 9:0] reg_win_interval,
    input  wire        sol_cov_release,
    input  wire        cov_win_ready,
    output wire        cov_snap_s1,
    output wire [ 7:0] cov_snap_index_s1,
    output reg         cov_win_start,
    output reg         cov_win_end_s2,
    output reg  [47:0] cov_win_end_index,
    output reg         cov_win_late_evt
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PERIOD_W = 6;  // log2 of AYB_SNAP_PERIOD
  localparam integer SNAP_W = 8;  // log2 of AYB_WIN_SNAPS
  localparam integer BEAT_W = PERIOD_W + AYB_WIN_INTERVAL_W;
  localparam integer END_BEAT_N = (AYB_WIN_SNAPS - 1) * AYB_SNAP_PERIOD;
  localparam [BEAT_W-1:0] END_BEAT = END_BEAT_N[BEAT_W-1:0];
  localparam [BEAT_W-1:0] BEAT_MAX = {BEAT_W{1'b1}};

  // STATE
  reg cov_run_q;  // RUN as seen in the previous cycle
  reg cov_pending_q;  // start requested, waiting for an allowed beat
  reg cov_late_q;  // a valid beat passed while the start was blocked
  reg cov_active_q;  // between start beat and end beat
  reg cov_hold_q;  // window ended, read-out not yet released
  reg cov_cadence_q;  // counting beats towards the next start
  reg [BEAT_W-1:0] cov_beat_q;  // valid beats since the last start beat

  // START REQUESTS
  wire cov_busy = cov_active_q | cov_hold_q;
  wire cov_run_rise = reg_run & ~cov_run_q;
  wire cov_single_req = reg_single & ~reg_run & ~cov_busy & ~cov_pending_q;
  wire cov_period_edge = cov_beat_q[PERIOD_W-1:0] == {PERIOD_W{1'b0}};
  wire cov_due = cov_cadence_q & reg_run & ing_beat_valid_s1 & cov_period_edge &
      (cov_beat_q[BEAT_W-1:PERIOD_W] >= reg_win_interval);
  wire cov_request = cov_pending_q | cov_run_rise | cov_single_req | cov_due;

  // A request only turns into a start on a valid beat outside any window and
  // its read-out. A valid beat that it has to skip makes the start late.
  wire cov_start = ing_beat_valid_s1 & cov_request & ~cov_busy & ~reg_abort;
  wire cov_blocked_beat = ing_beat_valid_s1 & cov_request & cov_busy;

  // SNAPSHOTS AND END
  wire cov_in_window = cov_active_q & ing_beat_valid_s1;
  wire cov_end = cov_in_window & (cov_beat_q == END_BEAT) & ~reg_abort;

  assign cov_snap_s1 = cov_start | (cov_in_window & cov_period_edge & ~reg_abort);
  assign cov_snap_index_s1 = cov_start ? {SNAP_W{1'b0}} : cov_beat_q[PERIOD_W+SNAP_W-1:PERIOD_W];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_run_q     <= 1'b0;
      cov_pending_q <= 1'b0;
      cov_late_q    <= 1'b0;
      cov_active_q  <= 1'b0;
      cov_hold_q    <= 1'b0;
      cov_cadence_q <= 1'b0;
      cov_beat_q    <= {BEAT_W{1'b0}};
    end else begin
      cov_run_q <= reg_run;

      if (reg_abort) begin
        cov_pending_q <= 1'b0;
        cov_late_q    <= 1'b0;
        cov_active_q  <= 1'b0;
        cov_hold_q    <= 1'b0;
        cov_cadence_q <= 1'b0;
      end else begin
        cov_pending_q <= cov_request & ~cov_start;

        if (cov_start) begin
          cov_late_q <= 1'b0;
        end else if (cov_blocked_beat) begin
          cov_late_q <= 1'b1;
        end

        if (cov_start) begin
          cov_active_q <= 1'b1;
        end else if (cov_end) begin
          cov_active_q <= 1'b0;
        end

        if (cov_end) begin
          cov_hold_q <= 1'b1;
        end else if (sol_cov_release & cov_win_ready) begin
          cov_hold_q <= 1'b0;
        end

        if (cov_start) begin
          cov_cadence_q <= 1'b1;
        end else if (cov_due) begin
          cov_cadence_q <= 1'b0;
        end
      end

      // The count saturates so that a long stop never aliases onto a start.
      if (cov_start) begin
        cov_beat_q <= {{(BEAT_W - 1) {1'b0}}, 1'b1};
      end else if (cov_cadence_q & ing_beat_valid_s1 & (cov_beat_q != BEAT_MAX)) begin
        cov_beat_q <= cov_beat_q + 1'b1;
      end
    end
  end

  // EVENTS AT S2
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_win_start     <= 1'b0;
      cov_win_end_s2    <= 1'b0;
      cov_win_end_index <= {AYB_CNT_W{1'b0}};
      cov_win_late_evt  <= 1'b0;
    end else begin
      cov_win_start    <= cov_start;
      cov_win_end_s2   <= cov_end;
      cov_win_late_evt <= cov_start & cov_late_q;
      if (cov_end) begin
        cov_win_end_index <= wb_count;
      end
    end
  end

endmodule
