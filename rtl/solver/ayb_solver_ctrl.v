// Solver phase control: configuration point, prefetch, solve phases, faults, status and events.
module ayb_solver_ctrl (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        reg_run,
    input  wire        reg_abort,
    input  wire [ 1:0] reg_beam_adaptive,
    input  wire        cov_win_start,
    input  wire        cov_win_end_s2,
    input  wire        cov_win_ready,
    input  wire        cov_window_active,
    // CONFIGURATION STORE
    output wire        eng_idle,
    output reg  [ 3:0] cfg_point_age,
    output reg         cfg_apply_req,
    input  wire        cfg_apply_done,
    // PHASES
    output wire        ctl_flush,
    output reg         ctl_prefetch_start,
    input  wire        load_prefetch_done,
    output reg         ctl_readout_start,
    input  wire        load_readout_done,
    output reg         ctl_sweep_start,
    output reg  [ 6:0] ctl_piv,
    output reg         ctl_advance,
    output reg         ctl_gram_clear,
    input  wire [ 7:0] seq_done,
    output reg         ctl_main_piv_req,
    output reg  [ 5:0] ctl_main_piv_idx,
    output reg  [31:0] ctl_main_piv_value,
    input  wire [31:0] buf_d0,
    input  wire        piv_d_valid,
    input  wire [31:0] piv_d_value,
    input  wire        main_valid,
    input  wire [ 5:0] main_idx,
    input  wire        main_bad,
    input  wire        main_nf,
    output reg         ctl_scale_go,
    output reg         ctl_q_we,
    output reg         ctl_gram_start,
    input  wire        gram_done,
    input  wire [ 1:0] gram_fault,
    input  wire [ 1:0] gram_nf,
    output reg         ctl_tzg_start,
    output reg         ctl_back_start,
    input  wire        back_done,
    input  wire [ 1:0] back_nf,
    input  wire [13:0] back_exp_max,
    input  wire [11:0] cfg_shift,
    output reg         ctl_write_start,
    input  wire        wr_done,
    input  wire        wr_writing,
    input  wire [ 1:0] wr_check_fault,
    output wire [ 1:0] ctl_part,
    output reg  [ 1:0] ctl_fallback,
    input  wire        sol_wb_we,
    input  wire        sol_wb_meta,
    input  wire        sol_wb_beam,
    input  wire [ 1:0] sol_wb_done,
    input  wire        buf_shared_nf,
    input  wire [ 1:0] buf_beam_nf,
    // STATUS
    output wire        sol_busy,
    output wire        sol_writing,
    output reg  [31:0] sol_status,
    output reg  [31:0] sol_cycles,
    output reg         sol_done_evt,
    output reg         sol_fault_evt,
    output reg  [ 1:0] sol_beam_fault_evt,
    output reg         sol_abort_done_evt
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [6:0] N_7 = AYB_NUM_DOF[6:0];
  localparam [4:0] DRAIN = 5'd14;  // lane pipeline and buffer write
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_APPLY = 4'd1;
  localparam [3:0] ST_PREFETCH = 4'd2;
  localparam [3:0] ST_READY = 4'd3;
  localparam [3:0] ST_WAIT_COV = 4'd4;
  localparam [3:0] ST_READOUT = 4'd5;
  localparam [3:0] ST_SWEEP = 4'd6;
  localparam [3:0] ST_SWEEP_DRAIN = 4'd7;
  localparam [3:0] ST_GRAM = 4'd8;
  localparam [3:0] ST_TZG = 4'd9;
  localparam [3:0] ST_TZG_DRAIN = 4'd10;
  localparam [3:0] ST_BACK = 4'd11;
  localparam [3:0] ST_WRITE = 4'd12;
  localparam [3:0] ST_FINISH = 4'd13;

  reg [ 3:0] ctl_state;
  reg        ctl_point_pending;  // a window started since the last configuration point
  reg        ctl_end_pending;
  reg        ctl_aborting;
  reg        ctl_run_q;
  reg        ctl_run_armed;  // RUN rose and no abort since, so windows follow
  reg        ctl_wait;  // one cycle for a started unit to leave its idle state
  reg [ 4:0] ctl_drain;
  reg [31:0] ctl_count;
  reg        ctl_counting;
  reg [31:0] ctl_last_write;
  reg        ctl_shared_nf;
  reg        ctl_piv_failed;
  reg [ 5:0] ctl_piv_fail_idx;
  reg [ 1:0] ctl_beam_nf;
  reg [ 1:0] ctl_part_q;
  reg        ctl_ended_q;  // the solve has ended and its write phase runs out

  assign ctl_flush = reg_abort;
  wire all_done = &seq_done;
  wire in_solve = (ctl_state >= ST_WAIT_COV);

  // A waiting commit starts once the solve has ended, or after an abort with RUN kept high.
  assign eng_idle = !ctl_run_armed && !cov_window_active && !ctl_end_pending &&
      (ctl_state == ST_IDLE || ctl_state == ST_READY || ctl_ended_q);
  assign sol_writing = wr_writing;
  // A clear of ADAPTIVE stops the beam's writes from the next cycle, taken from
  // the registered bit so that no path runs from the APB decode to the bank.
  assign ctl_part = ctl_part_q & reg_beam_adaptive;

  // RANGE CHECK
  // E = e - 62 must lie in -32..31 and SH - E in 0..47.
  function range_bad;
    input [6:0] exp_field;
    input [5:0] shift;
    reg signed [8:0] exponent;
    reg signed [8:0] effective;
    begin
      exponent = (exp_field == 0) ? 9'sd0 : $signed({2'b00, exp_field}) - 9'sd62;
      effective = $signed({3'b000, shift}) - exponent;
      range_bad = (exponent < -9'sd32) || (exponent > 9'sd31) || (effective < 9'sd0) ||
          (effective > 9'sd47);
    end
  endfunction

  wire [1:0] beam_range = {
    range_bad(back_exp_max[13:7], cfg_shift[11:6]), range_bad(back_exp_max[6:0], cfg_shift[5:0])
  };
  wire [1:0] beam_nf = ctl_beam_nf | gram_nf | back_nf;
  wire shared_fault = ctl_piv_failed | ctl_shared_nf;
  // The write unit keeps the check result of the solve before up to its next
  // start, so the result counts only from the write phase on.
  wire in_write = (ctl_state == ST_WRITE) || (ctl_state == ST_FINISH);
  wire [1:0] check_fault = wr_check_fault & {2{in_write}};
  reg [3:0] cause[0:1];
  integer b;

  always @(*) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (!ctl_part[b]) cause[b] = AYB_CAUSE_NONE;
      else if (shared_fault) cause[b] = AYB_CAUSE_SHARED;
      else if (gram_fault[b]) cause[b] = AYB_CAUSE_GRAM_PIVOT;
      else if (beam_nf[b]) cause[b] = AYB_CAUSE_NONFINITE;
      else if (beam_range[b]) cause[b] = AYB_CAUSE_SHIFT_RANGE;
      else if (check_fault[b]) cause[b] = AYB_CAUSE_CONSTRAINT;
      else cause[b] = AYB_CAUSE_NONE;
    end
  end

  wire [1:0] beam_own_fault = {
    (cause[1] != AYB_CAUSE_NONE) && (cause[1] != AYB_CAUSE_SHARED),
    (cause[0] != AYB_CAUSE_NONE) && (cause[0] != AYB_CAUSE_SHARED)
  };

  // RUN ARMING
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_run_q <= 1'b0;
      ctl_run_armed <= 1'b0;
    end else begin
      ctl_run_q <= reg_run;
      if (reg_abort || !reg_run) begin
        ctl_run_armed <= 1'b0;
      end else if (!ctl_run_q) begin
        ctl_run_armed <= 1'b1;
      end
    end
  end

  // MAIN SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_state <= ST_IDLE;
      ctl_point_pending <= 1'b0;
      ctl_end_pending <= 1'b0;
      ctl_aborting <= 1'b0;
      ctl_wait <= 1'b0;
      ctl_drain <= 5'd0;
      ctl_piv <= 7'd0;
      ctl_part_q <= 2'b00;
      ctl_fallback <= 2'b00;
      cfg_apply_req <= 1'b0;
      ctl_prefetch_start <= 1'b0;
      ctl_readout_start <= 1'b0;
      ctl_sweep_start <= 1'b0;
      ctl_advance <= 1'b0;
      ctl_gram_clear <= 1'b0;
      ctl_gram_start <= 1'b0;
      ctl_tzg_start <= 1'b0;
      ctl_back_start <= 1'b0;
      ctl_write_start <= 1'b0;
      sol_abort_done_evt <= 1'b0;
    end else begin
      cfg_apply_req <= 1'b0;
      ctl_prefetch_start <= 1'b0;
      ctl_readout_start <= 1'b0;
      ctl_sweep_start <= 1'b0;
      ctl_advance <= 1'b0;
      ctl_gram_clear <= 1'b0;
      ctl_gram_start <= 1'b0;
      ctl_tzg_start <= 1'b0;
      ctl_back_start <= 1'b0;
      ctl_write_start <= 1'b0;
      sol_abort_done_evt <= 1'b0;
      ctl_wait <= 1'b0;

      // Participation is latched at the window end and dropped when a beam
      // stops being adaptive.
      ctl_part_q <= ctl_part;
      if (cov_win_start) begin
        ctl_point_pending <= 1'b1;
      end
      if (cov_win_end_s2) begin
        ctl_end_pending <= 1'b1;
        if (!in_solve) begin
          ctl_part_q <= reg_beam_adaptive;
        end
      end

      if (reg_abort) begin
        ctl_state <= ST_IDLE;
        ctl_point_pending <= 1'b0;
        ctl_end_pending <= 1'b0;
        ctl_aborting <= 1'b1;
        ctl_part_q <= 2'b00;
      end else if (ctl_aborting) begin
        ctl_aborting <= 1'b0;
        sol_abort_done_evt <= 1'b1;
      end else begin
        case (ctl_state)
          ST_IDLE, ST_READY: begin
            if (ctl_point_pending || cov_win_start) begin
              ctl_point_pending <= 1'b0;
              cfg_apply_req <= 1'b1;
              ctl_state <= ST_APPLY;
            end else if (ctl_state == ST_READY && ctl_end_pending) begin
              ctl_end_pending <= 1'b0;
              ctl_state <= ST_WAIT_COV;
            end
          end
          ST_APPLY: begin
            if (cfg_apply_done) begin
              ctl_prefetch_start <= 1'b1;
              ctl_wait <= 1'b1;
              ctl_state <= ST_PREFETCH;
            end
          end
          ST_PREFETCH: begin
            if (!ctl_wait && !ctl_prefetch_start && load_prefetch_done) begin
              ctl_state <= ST_READY;
            end
          end
          ST_WAIT_COV: begin
            if (cov_win_ready) begin
              ctl_readout_start <= 1'b1;
              ctl_wait <= 1'b1;
              ctl_state <= ST_READOUT;
            end
          end
          ST_READOUT: begin
            if (!ctl_wait && !ctl_readout_start && load_readout_done) begin
              ctl_piv <= 7'd0;
              ctl_sweep_start <= 1'b1;
              ctl_gram_clear <= 1'b1;
              ctl_advance <= 1'b1;
              ctl_wait <= 1'b1;
              ctl_state <= ST_SWEEP;
            end
          end
          ST_SWEEP: begin
            if (!ctl_wait && !ctl_sweep_start && all_done) begin
              ctl_drain <= DRAIN;
              ctl_state <= ST_SWEEP_DRAIN;
            end
          end
          ST_SWEEP_DRAIN: begin
            ctl_drain <= ctl_drain - 5'd1;
            if (ctl_drain == 5'd1) begin
              ctl_advance <= 1'b1;
            end
            if (ctl_drain == 5'd0) begin
              if (ctl_piv == N_7) begin
                ctl_gram_start <= 1'b1;
                ctl_wait <= 1'b1;
                ctl_state <= ST_GRAM;
              end else begin
                ctl_piv <= ctl_piv + 7'd1;
                ctl_sweep_start <= 1'b1;
                ctl_wait <= 1'b1;
                ctl_state <= ST_SWEEP;
              end
            end
          end
          ST_GRAM: begin
            if (!ctl_wait && !ctl_gram_start && gram_done) begin
              ctl_tzg_start <= 1'b1;
              ctl_wait <= 1'b1;
              ctl_state <= ST_TZG;
            end
          end
          ST_TZG: begin
            if (!ctl_wait && !ctl_tzg_start && all_done) begin
              ctl_drain <= DRAIN;
              ctl_state <= ST_TZG_DRAIN;
            end
          end
          ST_TZG_DRAIN: begin
            ctl_drain <= ctl_drain - 5'd1;
            if (ctl_drain == 5'd0) begin
              ctl_back_start <= 1'b1;
              ctl_wait <= 1'b1;
              ctl_state <= ST_BACK;
            end
          end
          ST_BACK: begin
            if (!ctl_wait && !ctl_back_start && back_done) begin
              ctl_fallback <= {cause[1] != AYB_CAUSE_NONE, cause[0] != AYB_CAUSE_NONE};
              ctl_write_start <= 1'b1;
              ctl_wait <= 1'b1;
              ctl_state <= ST_WRITE;
            end
          end
          ST_WRITE: begin
            if (!ctl_wait && !ctl_write_start && wr_done) begin
              ctl_state <= ST_FINISH;
            end
          end
          ST_FINISH: begin
            ctl_state <= ST_IDLE;
          end
          default: begin
            ctl_state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  // END OF A SOLVE
  // A solve ends with its last shadow write, or with its write phase if it
  // writes nothing. An abort taken from that cycle on no longer discards it.
  localparam [3:0] AGE_MAX = 4'd15;
  localparam [3:0] AGE_START = 4'd3;  // the start pulse is two cycles after its beat
  localparam [3:0] AGE_LAST_WRITE = 4'd2;
  localparam [3:0] AGE_NO_WRITE = 4'd1;

  reg [1:0] ctl_beam_done;  // result of the beam written

  // The bank drops a write that is still on its port in the cycle after the
  // beam's clear, so that write does not count.
  wire port_write = sol_wb_we && ctl_part[sol_wb_beam];
  wire wrote = (ctl_last_write != 32'd0);
  wire [1:0] beam_done = ctl_beam_done | sol_wb_done;
  wire words_left = (ctl_part & ~beam_done) != 2'b00;
  wire end_by_write = (ctl_state == ST_WRITE) && wrote && !words_left && !ctl_ended_q;
  wire end_no_write = (ctl_state == ST_FINISH) && !wrote;
  wire ended = ctl_ended_q || end_by_write;
  wire       last_write = port_write && sol_wb_meta &&
      ((ctl_part & ~beam_done & ~(2'b01 << sol_wb_beam)) == 2'b00);
  wire finish = reg_abort ? (ctl_counting && ended) : (ctl_state == ST_FINISH);

  // SINGLE is taken again from the cycle of the last write.
  assign sol_busy = ctl_counting && !ended && !last_write && (ctl_state != ST_FINISH);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_beam_done <= 2'b00;
      ctl_ended_q   <= 1'b0;
    end else if (reg_abort || ctl_state == ST_IDLE || ctl_state == ST_READY) begin
      ctl_beam_done <= 2'b00;
      ctl_ended_q   <= 1'b0;
    end else begin
      ctl_beam_done <= beam_done;
      ctl_ended_q   <= ended;
    end
  end

  // STATUS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_status <= 32'd0;
      sol_done_evt <= 1'b0;
      sol_fault_evt <= 1'b0;
      sol_beam_fault_evt <= 2'b00;
    end else begin
      sol_done_evt <= finish;
      sol_fault_evt <= finish && shared_fault;
      sol_beam_fault_evt <= {2{finish}} & beam_own_fault;
      if (finish) begin
        sol_status <= {
          8'd0,
          cause[1],
          cause[0],
          2'b00,
          ctl_piv_fail_idx,
          4'd0,
          ctl_shared_nf,
          beam_own_fault[1],
          beam_own_fault[0],
          shared_fault
        };
      end
    end
  end

  // CONFIGURATION POINT
  // The point is the later of the start beat and the end of the solve before,
  // and each is seen one or two cycles late. The store compares this age with
  // the age of a waiting commit when the request arrives.
  reg [3:0] age_step;

  always @(*) begin
    age_step = (cfg_point_age == AGE_MAX) ? AGE_MAX : cfg_point_age + 4'd1;
    if (cov_win_start && age_step > AGE_START) age_step = AGE_START;
    if (end_by_write) age_step = AGE_LAST_WRITE;
    if (end_no_write) age_step = AGE_NO_WRITE;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_point_age <= AGE_MAX;
    end else if (reg_abort) begin
      cfg_point_age <= AGE_MAX;
    end else begin
      cfg_point_age <= age_step;
    end
  end

  // PIVOTS
  // Pivot 0 comes from the loaded diagonal, every later one from the diagonal
  // update that a lane issues first in the sweep before.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_main_piv_req <= 1'b0;
      ctl_main_piv_idx <= 6'd0;
      ctl_main_piv_value <= 32'd0;
      ctl_scale_go <= 1'b0;
      ctl_q_we <= 1'b0;
    end else begin
      ctl_main_piv_req <= 1'b0;
      ctl_scale_go <= 1'b0;
      ctl_q_we <= 1'b0;
      if (!reg_abort) begin
        if (ctl_sweep_start && ctl_piv == 0) begin
          ctl_main_piv_req   <= 1'b1;
          ctl_main_piv_idx   <= 6'd0;
          ctl_main_piv_value <= buf_d0;
        end else if (piv_d_valid && ctl_state == ST_SWEEP) begin
          ctl_main_piv_req   <= 1'b1;
          ctl_main_piv_idx   <= ctl_piv[5:0];
          ctl_main_piv_value <= piv_d_value;
        end
        if (main_valid) begin
          ctl_scale_go <= 1'b1;
          ctl_q_we <= 1'b1;
        end
      end
    end
  end

  // FAULT FLAGS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_shared_nf <= 1'b0;
      ctl_piv_failed <= 1'b0;
      ctl_piv_fail_idx <= 6'd0;
      ctl_beam_nf <= 2'b00;
    end else if (ctl_readout_start) begin
      ctl_shared_nf <= 1'b0;
      ctl_piv_failed <= 1'b0;
      ctl_piv_fail_idx <= 6'd0;
      ctl_beam_nf <= 2'b00;
    end else begin
      if (main_valid && main_bad && !ctl_piv_failed) begin
        ctl_piv_failed   <= 1'b1;
        ctl_piv_fail_idx <= main_idx;
      end
      if (buf_shared_nf || (main_valid && main_nf)) begin
        ctl_shared_nf <= 1'b1;
      end
      ctl_beam_nf <= ctl_beam_nf | buf_beam_nf;
    end
  end

  // SOLVE CYCLES
  // The window-end pulse is two cycles after its beat, so the count starts at 2.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_count <= 32'd0;
      ctl_counting <= 1'b0;
      ctl_last_write <= 32'd0;
      sol_cycles <= 32'd0;
    end else begin
      if (finish) begin
        ctl_counting <= 1'b0;
        // with no beam taking part the count ends with the write phase
        sol_cycles   <= wrote ? ctl_last_write : ctl_count;
      end else if (reg_abort) begin
        ctl_counting <= 1'b0;
      end else if (cov_win_end_s2 && !in_solve) begin
        ctl_counting <= 1'b1;
        ctl_count <= 32'd3;
        ctl_last_write <= 32'd0;
      end else if (ctl_counting) begin
        ctl_count <= ctl_count + 32'd1;
        if (port_write) begin
          ctl_last_write <= ctl_count;
        end
      end
    end
  end

endmodule
