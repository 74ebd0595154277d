// Formal top of one solver lane's schedule: its sequencer, the back substitution and the solver control as assumptions.
module ayb_solver_sched_formal #(
    parameter integer LANE = 0
) (
    input wire       clk,
    input wire       rst_n,
    input wire       flush,
    input wire       sweep_start,
    input wire [6:0] piv,
    input wire       scale_go,
    input wire       tzg_start,
    input wire       back_start
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer PIPE = AYB_FP_CMSUB_LAT + 1;
  localparam [5:0] LANE_ID = LANE[5:0];
  localparam [3:0] K_TACC = 4'd7;
  localparam [2:0] X_A_NXT = 3'd1;
  localparam [2:0] Y_A_CUR_NEG = 3'd0;
  localparam [1:0] ACC_T = 2'd3;
  localparam [3:0] ST_TZG = 4'd9;
  localparam [3:0] ST_BACK = 4'd10;
  localparam [1:0] SC_NONE = 2'd0;

  // SEQUENCER
  wire        seq_done;
  wire        op_valid;
  wire        op_x_rhs;
  wire        op_y_ram;
  wire [12:0] op_tag;
  wire [27:0] op_sel;
  wire        seq_back_start;
  wire [ 5:0] seq_back_row;

  ayb_solver_seq #(
      .LANE(LANE)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .seq_flush      (flush),
      .seq_sweep_start(sweep_start),
      .seq_piv        (piv),
      .seq_scale_go   (scale_go),
      .seq_tzg_start  (tzg_start),
      .seq_back_start (seq_back_start),
      .seq_back_row   (seq_back_row),
      .seq_done       (seq_done),
      .op_valid       (op_valid),
      .op_ram_rd      (),
      .op_rhs_rd      (),
      .op_ram_addr    (),
      .op_rhs_addr    (),
      .op_acc_ram     (),
      .op_acc_rhs     (),
      .op_x_rhs       (op_x_rhs),
      .op_y_ram       (op_y_ram),
      .op_conj        (),
      .op_wr_ram      (),
      .op_wr_rhs      (),
      .op_tag         (op_tag),
      .op_sel         (op_sel)
  );

  // BACK SUBSTITUTION
  // Diagonal and T values are left at zero, so the weight datapath drops out.
  wire back_done;
  wire back_t_we;

  ayb_solver_back u_back (
      .clk           (clk),
      .rst_n         (rst_n),
      .back_flush    (flush),
      .back_start    (back_start),
      .back_done     (back_done),
      .buf_d         (2048'd0),
      .buf_t0        (4096'd0),
      .buf_t1        (4096'd0),
      .seq_back_start(seq_back_start),
      .seq_back_row  (seq_back_row),
      .back_w        (),
      .back_t_we     (back_t_we),
      .back_t_beam   (),
      .back_t_idx    (),
      .back_t_data   (),
      .back_exp_max  (),
      .back_nf       ()
  );

  // RESET
  reg f_init = 1'b1;

  always @(posedge clk) begin
    f_init <= 1'b0;
  end

  always @(*) begin
    if (f_init) begin
      assume (!rst_n);
    end
  end

  // SOLVER CONTROL
  // The commands and the pivot index come from the solver control, which is
  // replaced by these assumptions. The same rules are asserted on the real
  // control in simulation (ayb_solver_sched_chk), there over all eight lanes.
  // Counting this lane alone allows more command timings, so it covers them.
  wire       f_command = sweep_start || tzg_start || back_start;
  reg  [4:0] f_quiet;
  reg  [6:0] f_piv_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_quiet <= 5'd0;
      f_piv_q <= 7'd0;
    end else begin
      f_piv_q <= piv;
      if (!(seq_done && back_done) || f_command) begin
        f_quiet <= 5'd0;
      end else if (f_quiet != 5'd31) begin
        f_quiet <= f_quiet + 5'd1;
      end
    end
  end

  always @(*) begin
    if (!rst_n) begin
      assume (!f_command && !scale_go && piv == 7'd0);
    end else begin
      assume ({2'b00, sweep_start} + {2'b00, tzg_start} + {2'b00, back_start} <= 3'd1);
      assume (!f_command || f_quiet >= PIPE);
      assume (piv == f_piv_q || sweep_start);
      assume (piv <= 7'd64);
    end
  end

  // SHARED REFERENCE
  // Every lane sees the same commands, so this model of the phase, the back
  // substitution row and the beam in use is the same for all eight lanes. A lane
  // that matches it cannot disagree with another lane.
  reg       f_tzg;  // the last lane command was T = Z g
  reg [5:0] f_tzg_step;
  reg       f_back_beam;
  reg [5:0] f_back_row;
  reg       f_beam_op;  // beam of a T read issued in the cycle before
  reg       f_tzg_op;
  reg [5:0] f_back_row_op;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_tzg <= 1'b0;
      f_tzg_step <= 6'd0;
      f_back_beam <= 1'b0;
      f_back_row <= 6'd0;
      f_beam_op <= 1'b0;
      f_tzg_op <= 1'b0;
      f_back_row_op <= 6'd0;
    end else begin
      if (tzg_start) begin
        f_tzg <= 1'b1;
      end else if (sweep_start || seq_back_start) begin
        f_tzg <= 1'b0;
      end
      f_tzg_step  <= tzg_start ? 6'd0 : f_tzg_step + 6'd1;
      f_back_beam <= !seq_back_start && !f_back_beam;
      if (seq_back_start) begin
        f_back_row <= seq_back_row;
      end
      f_beam_op <= f_tzg ? f_tzg_step[3] : f_back_beam;
      f_tzg_op <= f_tzg;
      f_back_row_op <= f_back_row;
    end
  end

  // DISTANCE PLAN
  // The back substitution of row i updates T[p] from the lane that keeps the
  // distance (i - p) mod 64, so no two lanes can reach one row from the same i.
  function automatic [7:0] keepers;
    input [5:0] gap;
    integer lane;
    integer slot;
    integer distance;
    begin
      keepers = 8'd0;
      for (lane = 0; lane < 8; lane = lane + 1) begin
        for (slot = 0; slot < 4; slot = slot + 1) begin
          distance = (slot == 0) ? lane + 1 : (slot == 1) ? 16 - lane :
                     (slot == 2) ? 17 + lane : 32 - lane;
          if (gap == distance[5:0] || (distance != 32 && gap + distance[5:0] == 6'd0)) begin
            keepers[lane] = 1'b1;
          end
        end
      end
    end
  endfunction

  integer    offset;
  reg  [7:0] plan;

  always @(*) begin
    for (offset = 0; offset < 64; offset = offset + 1) begin
      plan = keepers(offset[5:0]);
      assert ((plan & (plan - 8'd1)) == 8'd0);
    end
  end

  // LANE PIPELINE
  // The lane returns a result PIPE cycles after issue and a flush empties it
  // (a_result_after_pipe in simulation).
  wire            f_t_issue = op_valid && op_tag[3:0] == K_TACC;
  reg  [PIPE-1:0] f_busy_line;
  reg  [PIPE-1:0] f_t_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      f_busy_line <= {PIPE{1'b0}};
      f_t_line <= {PIPE{1'b0}};
    end else if (flush) begin
      f_busy_line <= {PIPE{1'b0}};
      f_t_line <= {PIPE{1'b0}};
    end else begin
      f_busy_line <= {f_busy_line[PIPE-2:0], op_valid};
      f_t_line <= {f_t_line[PIPE-2:0], f_t_issue};
    end
  end

  // PROPERTIES
  wire [5:0] t_row = op_tag[9:4];
  wire [5:0] t_offset = f_back_row_op - t_row;
  wire [7:0] t_keepers = keepers(t_offset);

  always @(*) begin
    if (rst_n) begin
      // no read of entry 0 of a pivot column
      if (op_valid && !op_x_rhs && op_sel[9:7] == X_A_NXT) begin
        assert (op_sel[6:1] != piv[5:0]);
      end
      if (op_valid && !op_y_ram && op_sel[18:16] == Y_A_CUR_NEG) begin
        assert (op_sel[15:10] + 6'd1 != piv[5:0]);
      end

      // pivot index held while an operation is in flight
      if (op_valid || |f_busy_line) begin
        assert (piv == f_piv_q);
      end

      // T rows: own rows in T = Z g, own distances in the back substitution
      if (f_t_issue && f_tzg_op) begin
        assert (t_row[2:0] == LANE_ID[2:0]);
      end
      if (f_t_issue && !f_tzg_op) begin
        assert (t_keepers[LANE]);
      end
      assert (!(f_t_line[PIPE-1] && back_t_we));

      // T read of the shared beam
      if (op_sel[27:26] == ACC_T) begin
        assert (op_sel[25] == f_beam_op);
      end
    end
  end

`ifdef FORMAL_COVER
  // REACH
  // The proof is not vacuous: each guarded case above occurs.
  always @(*) begin
    if (rst_n) begin
      cover (op_valid && !op_x_rhs && op_sel[9:7] == X_A_NXT);
      cover (op_valid && !op_y_ram && op_sel[18:16] == Y_A_CUR_NEG && op_tag[3:0] == 4'd1);
      cover (f_t_issue && f_tzg_op && op_sel[27:26] == ACC_T);
      cover (f_t_issue && !f_tzg_op && op_sel[25]);
      cover (f_t_line[PIPE-1] && !f_tzg);
      cover (back_t_we && u_back.back_row != 6'd63);
    end
  end
`endif

  // INDUCTION HELPERS
  // The sequencer follows the shared reference through T = Z g and the back
  // substitution.
  always @(*) begin
    if (rst_n && (u_seq.seq_state == ST_TZG || u_seq.seq_state == ST_BACK)) begin
      assert (u_seq.seq_scale_state == SC_NONE);
    end
    if (rst_n && u_seq.seq_state == ST_TZG) begin
      assert (f_tzg);
      assert ({u_seq.seq_count, u_seq.seq_beam, u_seq.seq_row} == f_tzg_step);
    end
    if (rst_n && u_seq.seq_state == ST_BACK) begin
      assert (!f_tzg);
      assert (u_seq.seq_beam == f_back_beam);
      assert (u_seq.seq_back_q == f_back_row);
    end
  end

endmodule

// Induction helpers inside each sequencer: the sweep state agrees with the pivot it was started for.
module ayb_solver_seq_props #(
    parameter integer LANE = 0
) (
    input wire        clk,
    input wire        rst_n,
    input wire [ 6:0] seq_piv,
    input wire [ 3:0] seq_state,
    input wire [ 1:0] seq_scale_state,
    input wire [ 6:0] seq_piv_q,
    input wire [47:0] seq_lo,           // range k at 6 k
    input wire [47:0] seq_hi,
    input wire [47:0] bound_lo,
    input wire [47:0] bound_hi,
    input wire [ 7:0] seq_mask_a,
    input wire [ 7:0] seq_mask_b,
    input wire [ 7:0] bound_ne_a,
    input wire [ 7:0] bound_ne_b,
    input wire [ 2:0] seq_range,
    input wire [ 5:0] seq_t,
    input wire [ 2:0] seq_row,
    input wire [ 6:0] own_first_row,
    input wire        own_pivot
);

  localparam [3:0] ST_A_DIAG = 4'd1;
  localparam [3:0] ST_A_RHS = 4'd2;
  localparam [3:0] ST_A_MAT = 4'd3;
  localparam [3:0] ST_B_MAT = 4'd4;
  localparam [3:0] ST_B_DIAG = 4'd5;
  localparam [3:0] ST_B_RHS = 4'd6;
  localparam [3:0] ST_B_GRAM = 4'd7;
  localparam [3:0] ST_START = 4'd11;
  localparam [1:0] SC_NONE = 2'd0;

  wire    sweeping = (seq_state >= ST_A_DIAG && seq_state <= ST_B_GRAM) ||
      seq_state == ST_START || seq_scale_state != SC_NONE;

  // Selects are written out, because a variable part-select leaves x bits that
  // the AIGER export refuses.
  reg [5:0] range_lo;
  reg [5:0] range_hi;
  reg range_a;
  reg range_b;
  integer k;

  always @(*) begin
    range_lo = 6'd0;
    range_hi = 6'd0;
    range_a  = 1'b0;
    range_b  = 1'b0;
    for (k = 0; k < 8; k = k + 1) begin
      if (seq_range == k[2:0]) begin
        range_lo = seq_lo[6*k+:6];
        range_hi = seq_hi[6*k+:6];
        range_a  = seq_mask_a[k];
        range_b  = seq_mask_b[k];
      end
    end
  end

  always @(*) begin
    if (rst_n && sweeping) begin
      assert (seq_piv_q == seq_piv);
      assert (seq_lo == bound_lo);
      assert (seq_hi == bound_hi);
      assert (seq_mask_a == bound_ne_a);
      assert (seq_mask_b == bound_ne_b);
    end
    if (rst_n && seq_state == ST_A_MAT) begin
      assert (range_a);
    end
    if (rst_n && seq_state == ST_B_MAT) begin
      assert (range_b);
      assert (seq_t > range_lo && seq_t <= range_hi);
    end
    if (rst_n && (seq_state == ST_A_DIAG || seq_state == ST_A_RHS)) begin
      assert (own_pivot);
    end
    if (rst_n && (seq_state == ST_B_DIAG || seq_state == ST_B_RHS)) begin
      assert (own_first_row < 7'd8 && {4'd0, seq_row} >= own_first_row);
    end
  end

endmodule

bind ayb_solver_seq ayb_solver_seq_props #(
    .LANE(LANE)
) u_formal_props (
    .clk(clk),
    .rst_n(rst_n),
    .seq_piv(seq_piv),
    .seq_state(seq_state),
    .seq_scale_state(seq_scale_state),
    .seq_piv_q(seq_piv_q),
    .seq_lo({
      seq_lo[7], seq_lo[6], seq_lo[5], seq_lo[4], seq_lo[3], seq_lo[2], seq_lo[1], seq_lo[0]
    }),
    .seq_hi({
      seq_hi[7], seq_hi[6], seq_hi[5], seq_hi[4], seq_hi[3], seq_hi[2], seq_hi[1], seq_hi[0]
    }),
    .bound_lo({
      bound_lo[7],
      bound_lo[6],
      bound_lo[5],
      bound_lo[4],
      bound_lo[3],
      bound_lo[2],
      bound_lo[1],
      bound_lo[0]
    }),
    .bound_hi({
      bound_hi[7],
      bound_hi[6],
      bound_hi[5],
      bound_hi[4],
      bound_hi[3],
      bound_hi[2],
      bound_hi[1],
      bound_hi[0]
    }),
    .seq_mask_a(seq_mask_a),
    .seq_mask_b(seq_mask_b),
    .bound_ne_a(bound_ne_a),
    .bound_ne_b(bound_ne_b),
    .seq_range(seq_range),
    .seq_t(seq_t),
    .seq_row(seq_row),
    .own_first_row(own_first_row),
    .own_pivot(own_pivot)
);
