// Covariance estimator: snapshot capture, paired accumulation in one-port RAM and read-out.
module ayb_cov #(
    parameter integer NUM_MAC = 33  // fewer only in layout trials
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          ing_beat_valid_s1,
    input  wire [  47:0] wb_count,
    input  wire          pst_valid_s6,
    input  wire [2047:0] pst_cov_win_s6,
    input  wire          reg_run,
    input  wire          reg_single,
    input  wire          reg_abort,
    input  wire [   9:0] reg_win_interval,
    input  wire          sol_cov_rd_en,
    input  wire [   5:0] sol_cov_rd_row,
    input  wire          sol_cov_release,
    output wire          cov_rd_valid,
    output wire [3167:0] cov_rd_data,
    output wire          cov_win_start,
    output wire          cov_win_end_s2,
    output wire [  47:0] cov_win_end_index,
    output wire          cov_win_ready,
    output wire          cov_window_active,
    output wire          cov_readout_active,
    output wire          cov_win_late_evt
);

  // Waiver: the shared header holds constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer SNAP_W = AYB_NUM_DOF * AYB_CPLX_W;  // 2048
  localparam integer SNAP_INDEX_W = 8;
  localparam integer SNAP_STAGES = AYB_STG_PST_OUT - AYB_STG_IN;  // s2 to s6
  localparam integer ROT_LEN = 2 * AYB_NUM_DOF;  // both snapshots, interleaved
  localparam integer ROT_W = ROT_LEN * AYB_CPLX_W;
  localparam integer PHASE_W = AYB_DOF_W + 1;  // row, then snapshot of the pair
  localparam integer ENTRY_W = 2 * AYB_ACC_W;  // {im, re}
  localparam integer RAM_DATA_W = 256;
  localparam integer RAM_COUNT = 13;
  localparam integer RAM_WORD_W = RAM_COUNT * RAM_DATA_W;
  localparam integer RD_LATENCY = 2;  // sol_cov_rd_en to cov_rd_valid
  localparam integer HALF_MAC = AYB_NUM_MAC - 1;  // MAC 32 serves rows below 32 only
  localparam integer LAST_PHASE_N = ROT_LEN - 1;
  localparam integer LAST_ROW_N = AYB_NUM_DOF - 1;
  localparam integer LAST_SNAP_N = AYB_WIN_SNAPS - 1;
  localparam [PHASE_W-1:0] LAST_PHASE = LAST_PHASE_N[PHASE_W-1:0];
  localparam [AYB_DOF_W-1:0] LAST_ROW = LAST_ROW_N[AYB_DOF_W-1:0];
  localparam [SNAP_INDEX_W-1:0] LAST_SNAP = LAST_SNAP_N[SNAP_INDEX_W-1:0];

  // WINDOW CONTROL
  wire cov_snap_s1;
  wire [SNAP_INDEX_W-1:0] cov_snap_index_s1;

  ayb_cov_win u_win (
      .clk              (clk),
      .rst_n            (rst_n),
      .ing_beat_valid_s1(ing_beat_valid_s1),
      .wb_count         (wb_count),
      .reg_run          (reg_run),
      .reg_single       (reg_single),
      .reg_abort        (reg_abort),
      .reg_win_interval (reg_win_interval),
      .sol_cov_release  (sol_cov_release),
      .cov_win_ready    (cov_win_ready),
      .cov_snap_s1      (cov_snap_s1),
      .cov_snap_index_s1(cov_snap_index_s1),
      .cov_win_start    (cov_win_start),
      .cov_win_end_s2   (cov_win_end_s2),
      .cov_win_end_index(cov_win_end_index),
      .cov_win_late_evt (cov_win_late_evt)
  );

  // SNAPSHOT BEATS, S2 TO S6
  reg [SNAP_STAGES-1:0] cov_snap_line;  // s2 in bit 0
  reg [SNAP_STAGES*SNAP_INDEX_W-1:0] cov_index_line;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_snap_line  <= {SNAP_STAGES{1'b0}};
      cov_index_line <= {(SNAP_STAGES * SNAP_INDEX_W) {1'b0}};
    end else if (reg_abort) begin
      cov_snap_line <= {SNAP_STAGES{1'b0}};
    end else begin
      cov_snap_line  <= {cov_snap_line[SNAP_STAGES-2:0], cov_snap_s1};
      cov_index_line <= {cov_index_line[(SNAP_STAGES-1)*SNAP_INDEX_W-1:0], cov_snap_index_s1};
    end
  end

  wire cov_snap_s6 = cov_snap_line[SNAP_STAGES-1] & pst_valid_s6;
  wire [SNAP_INDEX_W-1:0] cov_snap_index_s6 = cov_index_line[SNAP_STAGES*SNAP_INDEX_W-1:(SNAP_STAGES-1)*SNAP_INDEX_W];
  wire cov_take_a_s6 = cov_snap_s6 & ~cov_snap_index_s6[0];
  wire cov_take_b_s6 = cov_snap_s6 & cov_snap_index_s6[0];

  // CAPTURE REGISTERS
  reg [SNAP_W-1:0] cov_cap_a;
  reg [SNAP_W-1:0] cov_cap_b;

  always @(posedge clk) begin
    if (cov_take_a_s6) begin
      cov_cap_a <= pst_cov_win_s6;
    end
    if (cov_take_b_s6) begin
      cov_cap_b <= pst_cov_win_s6;
    end
  end

  // PASS REQUEST
  // Reads take the slots with cov_slot_wr_q low and write-backs the others. A
  // pass is loaded in a read slot so that its reads, three clocks after the
  // first phase, fall in read slots as well.
  reg  cov_slot_wr_q;
  reg  cov_pass_req_q;
  reg  cov_pass_first_q;
  reg  cov_pass_last_q;
  reg  cov_pass_early_q;  // the pass loads in the cycle after its request

  wire cov_pass_load = cov_pass_req_q & ~cov_slot_wr_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_slot_wr_q    <= 1'b0;
      cov_pass_req_q   <= 1'b0;
      cov_pass_first_q <= 1'b0;
      cov_pass_last_q  <= 1'b0;
      cov_pass_early_q <= 1'b0;
    end else begin
      cov_slot_wr_q <= ~cov_slot_wr_q;
      if (reg_abort) begin
        cov_pass_req_q <= 1'b0;
      end else if (cov_take_b_s6) begin
        cov_pass_req_q   <= 1'b1;
        cov_pass_first_q <= cov_snap_index_s6[SNAP_INDEX_W-1:1] == {(SNAP_INDEX_W - 1) {1'b0}};
        cov_pass_last_q  <= cov_snap_index_s6 == LAST_SNAP;
        cov_pass_early_q <= cov_slot_wr_q;
      end else if (cov_pass_load) begin
        cov_pass_req_q <= 1'b0;
      end
    end
  end

  // PASS PHASES
  reg                cov_valid_p0;
  reg  [PHASE_W-1:0] cov_phase_p0;
  reg                cov_first_p0;
  reg                cov_last_p0;
  reg                cov_valid_p1;
  reg  [PHASE_W-1:0] cov_phase_p1;
  reg                cov_first_p1;
  reg                cov_last_p1;
  reg                cov_valid_p2;
  reg  [PHASE_W-1:0] cov_phase_p2;
  reg                cov_first_p2;
  reg                cov_last_p2;

  // ROTATING SNAPSHOT REGISTER
  // Entry 2i holds z_a[i] and entry 2i + 1 holds z_b[i]. One step per clock
  // brings z[t] to entry 0 and z[t + s] to entry 2s for every MAC s.
  wire [  ROT_W-1:0] cov_rot_load;

  genvar i;
  generate
    for (i = 0; i < AYB_NUM_DOF; i = i + 1) begin : g_interleave
      assign cov_rot_load[2*AYB_CPLX_W*i+:AYB_CPLX_W] = cov_cap_a[AYB_CPLX_W*i+:AYB_CPLX_W];
      assign cov_rot_load[2*AYB_CPLX_W*i+AYB_CPLX_W+:AYB_CPLX_W] =
          cov_cap_b[AYB_CPLX_W*i+:AYB_CPLX_W];
    end
  endgenerate

  reg [ROT_W-1:0] cov_rot_p0;

  always @(posedge clk) begin
    if (cov_pass_load) begin
      cov_rot_p0 <= cov_rot_load;
    end else if (cov_valid_p0) begin
      cov_rot_p0 <= {cov_rot_p0[AYB_CPLX_W-1:0], cov_rot_p0[ROT_W-1:AYB_CPLX_W]};
    end
  end

  // PHASE SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_valid_p0 <= 1'b0;
      cov_phase_p0 <= {PHASE_W{1'b0}};
      cov_first_p0 <= 1'b0;
      cov_last_p0  <= 1'b0;
      cov_valid_p1 <= 1'b0;
      cov_phase_p1 <= {PHASE_W{1'b0}};
      cov_first_p1 <= 1'b0;
      cov_last_p1  <= 1'b0;
      cov_valid_p2 <= 1'b0;
      cov_phase_p2 <= {PHASE_W{1'b0}};
      cov_first_p2 <= 1'b0;
      cov_last_p2  <= 1'b0;
    end else begin
      if (reg_abort) begin
        cov_valid_p0 <= 1'b0;
      end else if (cov_pass_load) begin
        cov_valid_p0 <= 1'b1;
        cov_phase_p0 <= {PHASE_W{1'b0}};
        cov_first_p0 <= cov_pass_first_q;
        cov_last_p0  <= cov_pass_last_q;
      end else if (cov_valid_p0) begin
        cov_valid_p0 <= cov_phase_p0 != LAST_PHASE;
        cov_phase_p0 <= cov_phase_p0 + 1'b1;
      end

      cov_valid_p1 <= cov_valid_p0 & ~reg_abort;
      cov_phase_p1 <= cov_phase_p0;
      cov_first_p1 <= cov_first_p0;
      cov_last_p1  <= cov_last_p0;
      cov_valid_p2 <= cov_valid_p1 & ~reg_abort;
      cov_phase_p2 <= cov_phase_p1;
      cov_first_p2 <= cov_first_p1;
      cov_last_p2  <= cov_last_p1;
    end
  end

  // ROW READ AND WRITE-BACK
  // A row is read when its second product leaves the combine stage (p2) and
  // written back in p5, three clocks later. The low halves are added in p3
  // straight from the RAM output. The write slot in p3 changes that output, so
  // each MAC keeps the high halves in a register for p4.
  wire                 cov_first_load_p2 = cov_valid_p2 & ~cov_phase_p2[0];
  wire                 cov_pass_rd_p2 = cov_valid_p2 & cov_phase_p2[0];
  wire [AYB_DOF_W-1:0] cov_row_p2 = cov_phase_p2[PHASE_W-1:1];

  reg                  cov_valid_p3;
  reg  [AYB_DOF_W-1:0] cov_row_p3;
  reg                  cov_first_p3;
  reg                  cov_last_p3;
  reg                  cov_valid_p4;
  reg  [AYB_DOF_W-1:0] cov_row_p4;
  reg                  cov_first_p4;
  reg                  cov_last_p4;
  reg                  cov_valid_p5;
  reg  [AYB_DOF_W-1:0] cov_row_p5;
  reg                  cov_last_p5;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_valid_p3 <= 1'b0;
      cov_row_p3   <= {AYB_DOF_W{1'b0}};
      cov_first_p3 <= 1'b0;
      cov_last_p3  <= 1'b0;
      cov_valid_p4 <= 1'b0;
      cov_row_p4   <= {AYB_DOF_W{1'b0}};
      cov_first_p4 <= 1'b0;
      cov_last_p4  <= 1'b0;
      cov_valid_p5 <= 1'b0;
      cov_row_p5   <= {AYB_DOF_W{1'b0}};
      cov_last_p5  <= 1'b0;
    end else begin
      cov_valid_p3 <= cov_pass_rd_p2 & ~reg_abort;
      cov_row_p3   <= cov_row_p2;
      cov_first_p3 <= cov_first_p2;
      cov_last_p3  <= cov_last_p2;
      cov_valid_p4 <= cov_valid_p3 & ~reg_abort;
      cov_row_p4   <= cov_row_p3;
      cov_first_p4 <= cov_first_p3;
      cov_last_p4  <= cov_last_p3;
      cov_valid_p5 <= cov_valid_p4 & ~reg_abort;
      cov_row_p5   <= cov_row_p4;
      cov_last_p5  <= cov_last_p4;
    end
  end

  // MAC ARRAY
  // Waiver: the last macro is only partly filled, its upper read bits are unused.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [RAM_WORD_W-1:0] cov_ram_rdata;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [AYB_COV_WORD_W-1:0] cov_sum_p5;

  genvar s;
  generate
    for (s = 0; s < NUM_MAC; s = s + 1) begin : g_mac
      wire cov_pair_zero_p2;

      if (s == HALF_MAC) begin : g_half
        assign cov_pair_zero_p2 = cov_row_p2[AYB_DOF_W-1];
      end else begin : g_full
        assign cov_pair_zero_p2 = 1'b0;
      end

      ayb_cov_mac u_mac (
          .clk              (clk),
          .cov_x_p0         (cov_rot_p0[AYB_CPLX_W-1:0]),
          .cov_y_p0         (cov_rot_p0[2*AYB_CPLX_W*s+:AYB_CPLX_W]),
          .cov_first_load_p2(cov_first_load_p2),
          .cov_pair_load_p2 (cov_pass_rd_p2),
          .cov_pair_zero_p2 (cov_pair_zero_p2),
          .cov_lo_load_p3   (cov_valid_p3),
          .cov_hi_load_p4   (cov_valid_p4),
          .cov_fresh_p3     (cov_first_p3),
          .cov_fresh_p4     (cov_first_p4),
          .cov_old_word     (cov_ram_rdata[ENTRY_W*s+:ENTRY_W]),
          .cov_sum_p5       (cov_sum_p5[ENTRY_W*s+:ENTRY_W])
      );
    end

    // Entries past NUM_MAC are written as zero.
    for (s = NUM_MAC; s < AYB_NUM_MAC; s = s + 1) begin : g_unused
      assign cov_sum_p5[ENTRY_W*s+:ENTRY_W] = {ENTRY_W{1'b0}};
    end
  endgenerate

  // READ-OUT REQUESTS
  reg [RD_LATENCY-1:0] cov_ro_line;  // RAM read in bit 0, data valid in the last bit
  reg [ AYB_DOF_W-1:0] cov_ro_row;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_ro_line <= {RD_LATENCY{1'b0}};
      cov_ro_row  <= {AYB_DOF_W{1'b0}};
    end else begin
      cov_ro_line <= {cov_ro_line[RD_LATENCY-2:0], sol_cov_rd_en & cov_win_ready};
      cov_ro_row  <= sol_cov_rd_row;
    end
  end

  assign cov_rd_valid = cov_ro_line[RD_LATENCY-1];
  assign cov_rd_data  = cov_ram_rdata[AYB_COV_WORD_W-1:0];

  // ACCUMULATOR RAM
  // The pass and the read-out never overlap: a window's first pass waits for
  // the release of the previous read-out.
  wire cov_ram_we = cov_valid_p5;
  wire cov_ram_ce = cov_valid_p5 | cov_pass_rd_p2 | cov_ro_line[0];
  wire [AYB_DOF_W-1:0] cov_ram_addr = cov_valid_p5 ? cov_row_p5 :
      cov_pass_rd_p2 ? cov_row_p2 : cov_ro_row;
  wire [RAM_WORD_W-1:0] cov_ram_wdata = {{(RAM_WORD_W - AYB_COV_WORD_W) {1'b0}}, cov_sum_p5};

  genvar m;
  generate
    for (m = 0; m < RAM_COUNT; m = m + 1) begin : g_ram
      ayb_ram_sp #(
          .DEPTH (AYB_NUM_DOF),
          .ADDR_W(AYB_DOF_W),
          .DATA_W(RAM_DATA_W)
      ) u_ram (
          .clk  (clk),
          .ce   (cov_ram_ce),
          .we   (cov_ram_we),
          .addr (cov_ram_addr),
          .wdata(cov_ram_wdata[RAM_DATA_W*m+:RAM_DATA_W]),
          .rdata(cov_ram_rdata[RAM_DATA_W*m+:RAM_DATA_W])
      );
    end
  endgenerate

  // HAND-OVER
  // A last pass that loaded without waiting for a read slot hands over one clock
  // after its last write-back, so the sums reach the solver a fixed number of
  // clocks after the window-end beat. The early flag holds until then because
  // no pass loads before the release.
  reg  cov_ready_q;
  reg  cov_open_q;
  reg  cov_handover_late_q;

  wire cov_last_write = cov_valid_p5 & cov_last_p5 & (cov_row_p5 == LAST_ROW);
  wire cov_handover = (cov_last_write & ~cov_pass_early_q) | cov_handover_late_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cov_ready_q         <= 1'b0;
      cov_open_q          <= 1'b0;
      cov_handover_late_q <= 1'b0;
    end else if (reg_abort) begin
      cov_ready_q         <= 1'b0;
      cov_open_q          <= 1'b0;
      cov_handover_late_q <= 1'b0;
    end else begin
      cov_handover_late_q <= cov_last_write & cov_pass_early_q;

      if (cov_handover) begin
        cov_ready_q <= 1'b1;
      end else if (sol_cov_release) begin
        cov_ready_q <= 1'b0;
      end

      if (cov_win_start) begin
        cov_open_q <= 1'b1;
      end else if (cov_handover) begin
        cov_open_q <= 1'b0;
      end
    end
  end

  assign cov_win_ready      = cov_ready_q;
  assign cov_window_active  = cov_open_q | cov_win_start;
  assign cov_readout_active = cov_ready_q;

endmodule
