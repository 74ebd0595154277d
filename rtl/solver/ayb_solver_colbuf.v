// Solver column buffers, diagonal, Gram sums and T vectors, each entry written by the lane that owns it.
module ayb_solver_colbuf (
    input  wire          clk,
    input  wire          rst_n,
    // LANE ISSUE AND RESULTS
    input  wire [ 223:0] lane_sel,
    output reg  [ 511:0] lane_acc,
    output reg  [ 511:0] lane_x,
    output reg  [ 511:0] lane_y,
    input  wire [   7:0] res_valid,
    input  wire [ 103:0] res_tag,
    input  wire [ 511:0] res_data,
    // CONTROL
    input  wire          buf_advance,
    input  wire          buf_gram_clear,
    input  wire [   5:0] buf_piv,
    // LOADER
    input  wire [   7:0] load_a_we,
    input  wire [  47:0] load_a_idx,
    input  wire [ 511:0] load_a_data,
    input  wire          load_z_we,
    input  wire [   2:0] load_z_idx,
    input  wire [  63:0] load_z_data,
    input  wire          load_d_we,
    input  wire [   5:0] load_d_idx,
    input  wire [  31:0] load_d_data,
    // PIVOT
    input  wire [  31:0] piv_q,
    input  wire          piv_q_we,
    input  wire [   5:0] piv_q_idx,
    output reg           piv_d_valid,
    output reg  [  31:0] piv_d_value,
    // CONSTRAINT SOLVE
    input  wire [ 511:0] gram_g,
    // BACK SUBSTITUTION
    input  wire [ 127:0] back_w,
    input  wire          back_t_we,
    input  wire          back_t_beam,
    input  wire [   5:0] back_t_idx,
    input  wire [  63:0] back_t_data,
    // READ PORTS
    output wire [2047:0] buf_d,
    output wire [1279:0] buf_g,
    output wire [4095:0] buf_t0,
    output wire [4095:0] buf_t1,
    // CHECKS
    output reg           buf_shared_nf,
    output reg  [   1:0] buf_beam_nf
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = 8;
  localparam integer N = 64;
  localparam integer RANGES = 8;
  localparam integer SEL_W = 28;
  localparam integer TAG_W = 13;
  localparam integer GRAM_E = 20;
  localparam [63:0] NEG_MASK = {1'b1, 31'd0, 1'b1, 31'd0};
  localparam [63:0] CONJ_MASK = {1'b1, 63'd0};

  // OPERAND SOURCES, SHARED WITH ayb_solver_seq
  localparam [2:0] X_N_CUR = 3'd0;
  localparam [2:0] X_A_NXT = 3'd1;
  localparam [2:0] X_Z_NXT = 3'd2;
  localparam [2:0] X_ZQ_CUR = 3'd3;
  localparam [2:0] X_W = 3'd4;
  localparam [2:0] Y_A_CUR_NEG = 3'd0;
  localparam [2:0] Y_Z_CUR_NEG = 3'd1;
  localparam [2:0] Y_Z_CUR = 3'd2;
  localparam [2:0] Y_QN = 3'd3;
  localparam [2:0] Y_G_NEG = 3'd4;
  localparam [1:0] ACC_D = 2'd1;
  localparam [1:0] ACC_G = 2'd2;
  localparam [1:0] ACC_T = 2'd3;

  // RESULT KINDS, SHARED WITH ayb_solver_seq
  localparam [3:0] K_MAT = 4'd1;
  localparam [3:0] K_DIAG = 4'd2;
  localparam [3:0] K_RHS = 4'd3;
  localparam [3:0] K_GRAM = 4'd4;
  localparam [3:0] K_SCN = 4'd5;
  localparam [3:0] K_SCZ = 4'd6;
  localparam [3:0] K_TACC = 4'd7;

  // RESULT FIELDS
  // A pivot-column result is placed by its offset from the pivot, which is one
  // of the eight distances d or 64 - d that its lane keeps.
  wire [  LANES-1:0] res_column;
  wire [  LANES-1:0] res_diag;
  wire [  LANES-1:0] res_pivot_row;
  wire [  LANES-1:0] res_gram;
  wire [  LANES-1:0] res_scaled;
  wire [  LANES-1:0] res_scaled_z;
  wire [  LANES-1:0] res_t;
  wire [  LANES-1:0] res_beam;
  wire [  LANES-1:0] res_conj;
  wire [6*LANES-1:0] res_idx;
  wire [6*LANES-1:0] res_offset;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_res
      wire [TAG_W-1:0] tag = res_tag[TAG_W*lane+:TAG_W];
      wire             live = res_valid[lane];

      assign res_column[lane] = live & (tag[3:0] == K_MAT) & tag[10];
      assign res_diag[lane] = live & (tag[3:0] == K_DIAG);
      assign res_pivot_row[lane] = live & (tag[3:0] == K_RHS) & tag[10];
      assign res_gram[lane] = live & (tag[3:0] == K_GRAM);
      assign res_scaled[lane] = live & (tag[3:0] == K_SCN);
      assign res_scaled_z[lane] = live & (tag[3:0] == K_SCZ);
      assign res_t[lane] = live & (tag[3:0] == K_TACC);
      assign res_beam[lane] = tag[12];
      assign res_conj[lane] = tag[11];
      assign res_idx[6*lane+:6] = tag[9:4];
      assign res_offset[6*lane+:6] = tag[9:4] - buf_piv;
    end
  endgenerate

  // COLUMN VALUES
  // Entry d of a holds row (pivot + d) mod 64 of its column, so every entry has
  // one lane as writer, both for the load of column 0 and for the sweep results.
  // Entry 0 is the pivot itself and is never read.
  wire [64*N-1:0] a_cur_all;
  wire [64*N-1:0] a_nxt_all;

  assign a_cur_all[63:0] = 64'd0;
  assign a_nxt_all[63:0] = 64'd0;

  genvar range;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_a_lane
      wire [63:0] res_word = res_conj[lane] ?
          (res_data[64*lane+:64] ^ CONJ_MASK) : res_data[64*lane+:64];

      for (range = 0; range < RANGES; range = range + 1) begin : g_a_range
        // Distance 32 has no wrapped range.
        if (lane != 0 || range != RANGES - 1) begin : g_entry
          localparam integer DIST = (range / 2 == 0) ? lane + 1 :
                                    (range / 2 == 1) ? 16 - lane :
                                    (range / 2 == 2) ? 17 + lane : 32 - lane;
          localparam integer OFFSET = (range % 2 == 0) ? DIST : N - DIST;
          localparam [5:0] OFFSET_6 = OFFSET[5:0];

          reg  [63:0] a_cur;
          reg  [63:0] a_nxt;
          wire        res_hit = res_column[lane] & (res_offset[6*lane+:6] == OFFSET_6);
          wire        load_hit = load_a_we[lane] & (load_a_idx[6*lane+:6] == OFFSET_6);

          always @(posedge clk) begin
            if (buf_advance) begin
              a_cur <= a_nxt;
            end
            if (res_hit) begin
              a_nxt <= res_word;
            end else if (load_hit) begin
              a_nxt <= load_a_data[64*lane+:64];
            end
          end

          assign a_cur_all[64*OFFSET+:64] = a_cur;
          assign a_nxt_all[64*OFFSET+:64] = a_nxt;
        end
      end
    end
  endgenerate

  // OWN ROWS
  // Row p = 8 r + l of n, D and the Gram entries e = 8 r + l belong to lane l.
  wire [64*N-1:0] n_cur_all;
  wire [32*N-1:0] diag_all;
  wire [64*GRAM_E-1:0] gram_all;

  genvar row;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_own_lane
      for (row = 0; row < N / LANES; row = row + 1) begin : g_own_row
        localparam integer P = LANES * row + lane;
        localparam [5:0] P_6 = P[5:0];
        localparam [2:0] ROW_3 = row[2:0];

        reg  [63:0] n_cur;
        reg  [63:0] n_nxt;
        reg  [31:0] diag;
        wire        scaled_hit = res_scaled[lane] & (res_idx[6*lane+3+:3] == ROW_3);
        wire        diag_hit = res_diag[lane] & (res_idx[6*lane+3+:3] == ROW_3);

        always @(posedge clk) begin
          if (buf_advance) begin
            n_cur <= n_nxt;
          end
          if (scaled_hit) begin
            n_nxt <= res_data[64*lane+:64];
          end
        end

        // The reciprocal pivot replaces D of its row after the pivot step.
        always @(posedge clk) begin
          if (diag_hit) begin
            diag <= res_data[64*lane+:32];
          end else if (piv_q_we && piv_q_idx == P_6) begin
            diag <= piv_q;
          end else if (load_d_we && load_d_idx == P_6) begin
            diag <= load_d_data;
          end
        end

        assign n_cur_all[64*P+:64] = n_cur;
        assign diag_all[32*P+:32]  = diag;

        if (P < GRAM_E) begin : g_gram
          reg [63:0] gram;

          always @(posedge clk) begin
            if (res_gram[lane] && res_idx[6*lane+3+:2] == ROW_3[1:0]) begin
              gram <= res_data[64*lane+:64];
            end else if (buf_gram_clear) begin
              gram <= 64'd0;
            end
          end

          assign gram_all[64*P+:64] = gram;
        end
      end
    end
  endgenerate

  // CONSTRAINT ROWS
  // Row j of Z is written by whichever lane owns pivot j, so it arrives on one
  // shared pivot-row path. The scaled copy zq[c] comes from lane c.
  reg     [63:0] pivot_row_word;
  reg     [ 2:0] pivot_row_col;
  integer        source;

  always @(*) begin
    pivot_row_word = 64'd0;
    pivot_row_col  = 3'd0;
    for (source = 0; source < LANES; source = source + 1) begin
      pivot_row_word = pivot_row_word | ({64{res_pivot_row[source]}} & res_data[64*source+:64]);
      pivot_row_col  = pivot_row_col | ({3{res_pivot_row[source]}} & res_idx[6*source+:3]);
    end
  end

  wire [64*LANES-1:0] z_cur_all;
  wire [64*LANES-1:0] z_nxt_all;
  wire [64*LANES-1:0] zq_cur_all;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_z
      localparam [2:0] COL_3 = lane[2:0];

      reg [63:0] z_cur;
      reg [63:0] z_nxt;
      reg [63:0] zq_cur;
      reg [63:0] zq_nxt;

      always @(posedge clk) begin
        if (buf_advance) begin
          z_cur  <= z_nxt;
          zq_cur <= zq_nxt;
        end
        if (|res_pivot_row && pivot_row_col == COL_3) begin
          z_nxt <= pivot_row_word;
        end else if (load_z_we && load_z_idx == COL_3) begin
          z_nxt <= load_z_data;
        end
        if (res_scaled_z[lane]) begin
          zq_nxt <= res_data[64*lane+:64];
        end
      end

      assign z_cur_all[64*lane+:64]  = z_cur;
      assign z_nxt_all[64*lane+:64]  = z_nxt;
      assign zq_cur_all[64*lane+:64] = zq_cur;
    end
  endgenerate

  // T VECTORS
  // The back substitution updates T[p] from the lane that keeps distance i - p,
  // so every lane can write every row. All lanes work on the same beam in a
  // cycle, and at most one writer reaches a row, so one word per row is muxed
  // and then taken by the beam's vector.
  wire [64*N-1:0] t0_all;
  wire [64*N-1:0] t1_all;

  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_t
      localparam [5:0] P_6 = entry[5:0];

      reg     [63:0] t0;
      reg     [63:0] t1;
      reg     [63:0] t_word;
      reg            t_we0;
      reg            t_we1;
      integer        writer;

      always @(*) begin
        t_word = {64{back_t_we && back_t_idx == P_6}} & back_t_data;
        t_we0  = back_t_we && back_t_idx == P_6 && !back_t_beam;
        t_we1  = back_t_we && back_t_idx == P_6 && back_t_beam;
        for (writer = 0; writer < LANES; writer = writer + 1) begin
          if (res_t[writer] && res_idx[6*writer+:6] == P_6) begin
            t_word = t_word | res_data[64*writer+:64];
            t_we0  = t_we0 | !res_beam[writer];
            t_we1  = t_we1 | res_beam[writer];
          end
        end
      end

      always @(posedge clk) begin
        if (t_we0) begin
          t0 <= t_word;
        end
        if (t_we1) begin
          t1 <= t_word;
        end
      end

      assign t0_all[64*entry+:64] = t0;
      assign t1_all[64*entry+:64] = t1;
    end
  endgenerate

  // OPERAND MUXES
  // Every read is an AND-OR over one-hot selects. The T operand of all lanes
  // shares one beam, as the lanes step through the beams together.
  reg     [64*N-1:0] t_beam_all;
  reg                acc_t_beam;
  integer            index;

  always @(*) begin
    acc_t_beam = 1'b0;
    for (index = 0; index < LANES; index = index + 1) begin
      acc_t_beam = acc_t_beam | ((lane_sel[SEL_W*index+26+:2] == ACC_T) & lane_sel[SEL_W*index+25]);
    end
    t_beam_all = acc_t_beam ? t1_all : t0_all;
  end

  // The beam bit of the T operand is read for all lanes together above.
  /* verilator lint_off UNUSEDSIGNAL */
  reg     [SEL_W-1:0] sel;
  /* verilator lint_on UNUSEDSIGNAL */
  reg     [      5:0] x_offset;
  reg     [      5:0] y_offset;
  reg     [     63:0] pick_n;
  reg     [     63:0] pick_a_nxt;
  reg     [     63:0] pick_a_cur;
  reg     [     63:0] pick_t;
  reg     [     63:0] pick_d;
  reg     [     63:0] pick_g;
  reg     [    511:0] pick_acc;
  reg     [    511:0] pick_x;
  reg     [    511:0] pick_y;
  integer             reader;
  integer             item;

  always @(*) begin
    pick_acc = 512'd0;
    pick_x   = 512'd0;
    pick_y   = 512'd0;
    for (reader = 0; reader < LANES; reader = reader + 1) begin
      sel = lane_sel[SEL_W*reader+:SEL_W];

      // column values relative to their pivot, a_cur one column behind a_nxt
      x_offset = sel[6:1] - buf_piv;
      y_offset = sel[15:10] - buf_piv + 6'd1;

      pick_n = 64'd0;
      pick_a_nxt = 64'd0;
      pick_a_cur = 64'd0;
      pick_t = 64'd0;
      for (item = 0; item < N; item = item + 1) begin
        pick_n = pick_n | ({64{sel[6:1] == item[5:0]}} & n_cur_all[64*item+:64]);
        pick_a_nxt = pick_a_nxt | ({64{x_offset == item[5:0]}} & a_nxt_all[64*item+:64]);
        pick_a_cur = pick_a_cur | ({64{y_offset == item[5:0]}} & a_cur_all[64*item+:64]);
        pick_t = pick_t | ({64{sel[24:19] == item[5:0]}} & t_beam_all[64*item+:64]);
      end

      // own diagonal and Gram entries
      pick_d = 64'd0;
      pick_g = 64'd0;
      for (item = 0; item < N / LANES; item = item + 1) begin
        pick_d[31:0] = pick_d[31:0] |
            ({32{sel[24:22] == item[2:0]}} & diag_all[32*(LANES*item+reader)+:32]);
        if (LANES * item + reader < GRAM_E) begin
          pick_g = pick_g | ({64{sel[23:22] == item[1:0]}} & gram_all[64*(LANES*item+reader)+:64]);
        end
      end

      // x: {src, idx, beam} in sel[9:0]
      pick_x[64*reader+:64] =
          ({64{sel[9:7] == X_N_CUR}} & pick_n) |
          ({64{sel[9:7] == X_A_NXT}} & pick_a_nxt) |
          ({64{sel[9:7] == X_Z_NXT}} & z_nxt_all[64*reader+:64]) |
          ({64{sel[9:7] == X_ZQ_CUR}} & zq_cur_all[64*sel[3:1]+:64]) |
          ({64{sel[9:7] == X_W}} & (sel[0] ? back_w[127:64] : back_w[63:0]));

      // y: {src, idx} in sel[18:10]
      pick_y[64*reader+:64] =
          ({64{sel[18:16] == Y_A_CUR_NEG}} & (pick_a_cur ^ NEG_MASK)) |
          ({64{sel[18:16] == Y_Z_CUR_NEG}} & (z_cur_all[64*sel[12:10]+:64] ^ NEG_MASK)) |
          ({64{sel[18:16] == Y_Z_CUR}} & z_cur_all[64*sel[12:10]+:64]) |
          ({64{sel[18:16] == Y_QN}} & {32'd0, piv_q}) |
          ({64{sel[18:16] == Y_G_NEG}} & (gram_g[64*sel[12:10]+:64] ^ NEG_MASK));

      // acc: {src, beam, idx} in sel[27:19]
      pick_acc[64*reader+:64] =
          ({64{sel[27:26] == ACC_D}} & pick_d) |
          ({64{sel[27:26] == ACC_G}} & pick_g) |
          ({64{sel[27:26] == ACC_T}} & pick_t);
    end
  end

  always @(posedge clk) begin
    lane_acc <= pick_acc;
    lane_x   <= pick_x;
    lane_y   <= pick_y;
  end

  // PIVOT HAND-OFF
  // The diagonal result of the next pivot index goes straight to the pivot unit.
  reg        pivot_hit;
  reg [31:0] pivot_value;

  always @(*) begin
    pivot_hit   = 1'b0;
    pivot_value = 32'd0;
    for (source = 0; source < LANES; source = source + 1) begin
      if (res_diag[source] && res_tag[TAG_W*source+10]) begin
        pivot_hit   = 1'b1;
        pivot_value = res_data[64*source+:32];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      piv_d_valid <= 1'b0;
    end else begin
      piv_d_valid <= pivot_hit;
    end
  end

  always @(posedge clk) begin
    piv_d_value <= pivot_value;
  end

  // NON-FINITE CHECK
  // A part with exponent field 127 is non-finite. The imaginary part of a
  // diagonal result is discarded and so not checked.
  reg           nf_shared;
  reg     [1:0] nf_beam;
  reg           nf_re;
  reg           nf_im;
  integer       check;

  always @(*) begin
    nf_shared = 1'b0;
    nf_beam   = 2'b00;
    for (check = 0; check < LANES; check = check + 1) begin
      nf_re = (res_data[64*check+24+:7] == AYB_FP_EXP_NF[6:0]);
      nf_im = (res_data[64*check+56+:7] == AYB_FP_EXP_NF[6:0]);
      if (res_valid[check]) begin
        case (res_tag[TAG_W*check+:4])
          K_MAT, K_SCN: nf_shared = nf_shared | nf_re | nf_im;
          K_DIAG: nf_shared = nf_shared | nf_re;
          K_RHS, K_GRAM, K_SCZ, K_TACC: begin
            if (res_tag[TAG_W*check+12]) nf_beam[1] = nf_beam[1] | nf_re | nf_im;
            else nf_beam[0] = nf_beam[0] | nf_re | nf_im;
          end
          default: begin
          end
        endcase
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      buf_shared_nf <= 1'b0;
      buf_beam_nf   <= 2'b00;
    end else begin
      buf_shared_nf <= nf_shared;
      buf_beam_nf   <= nf_beam;
    end
  end

  // READ PORTS
  assign buf_d  = diag_all;
  assign buf_g  = gram_all;
  assign buf_t0 = t0_all;
  assign buf_t1 = t1_all;

endmodule
