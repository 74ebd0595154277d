// Operation sequencer of one solver lane for the sweeps, T = Z g and the back substitution.
module ayb_solver_seq #(
    parameter integer LANE = 0
) (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        seq_flush,
    // COMMANDS
    input  wire        seq_sweep_start,
    input  wire [ 6:0] seq_piv,
    input  wire        seq_scale_go,
    input  wire        seq_tzg_start,
    input  wire        seq_back_start,
    input  wire [ 5:0] seq_back_row,
    output wire        seq_done,
    // ISSUED OPERATION
    output reg         op_valid,
    output reg         op_ram_rd,
    output reg         op_rhs_rd,
    output reg  [ 7:0] op_ram_addr,
    output reg  [ 5:0] op_rhs_addr,
    output reg         op_acc_ram,
    output reg         op_acc_rhs,
    output reg         op_x_rhs,
    output reg         op_y_ram,
    output reg         op_conj,
    output reg         op_wr_ram,
    output reg         op_wr_rhs,
    output reg  [12:0] op_tag,
    output reg  [27:0] op_sel
);

  // OPERAND SOURCES, SHARED WITH ayb_solver_colbuf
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
  localparam [1:0] ACC_ZERO = 2'd0;
  localparam [1:0] ACC_D = 2'd1;
  localparam [1:0] ACC_G = 2'd2;
  localparam [1:0] ACC_T = 2'd3;

  // RESULT KINDS, SHARED WITH ayb_solver_colbuf
  localparam [3:0] K_MAT = 4'd1;
  localparam [3:0] K_DIAG = 4'd2;
  localparam [3:0] K_RHS = 4'd3;
  localparam [3:0] K_GRAM = 4'd4;
  localparam [3:0] K_SCN = 4'd5;
  localparam [3:0] K_SCZ = 4'd6;
  localparam [3:0] K_TACC = 4'd7;

  // LANE CONSTANTS
  // Distances s and 33 - s share a lane, so the active pairs stay balanced.
  localparam integer DIST0 = LANE + 1;
  localparam integer DIST1 = 16 - LANE;
  localparam integer DIST2 = 17 + LANE;
  localparam integer DIST3 = 32 - LANE;
  localparam [1:0] GRAM_LAST = (LANE < 4) ? 2'd2 : 2'd1;  // 20 Gram entries over 8 lanes
  localparam [5:0] LANE_ID = LANE[5:0];
  localparam integer N = 64;

  // STATES
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_A_DIAG = 4'd1;
  localparam [3:0] ST_A_RHS = 4'd2;
  localparam [3:0] ST_A_MAT = 4'd3;
  localparam [3:0] ST_B_MAT = 4'd4;
  localparam [3:0] ST_B_DIAG = 4'd5;
  localparam [3:0] ST_B_RHS = 4'd6;
  localparam [3:0] ST_B_GRAM = 4'd7;
  localparam [3:0] ST_END = 4'd8;
  localparam [3:0] ST_TZG = 4'd9;
  localparam [3:0] ST_BACK = 4'd10;
  localparam [3:0] ST_START = 4'd11;

  localparam [1:0] SC_NONE = 2'd0;
  localparam [1:0] SC_WAIT = 2'd1;
  localparam [1:0] SC_ROWS = 2'd2;
  localparam [1:0] SC_COL = 2'd3;

  function [5:0] distance;
    input [1:0] slot;
    begin
      case (slot)
        2'd0: distance = DIST0[5:0];
        2'd1: distance = DIST1[5:0];
        2'd2: distance = DIST2[5:0];
        default: distance = DIST3[5:0];
      endcase
    end
  endfunction

  // Gram entry e of a beam: (k, l) in row order of the upper triangle.
  function [3:0] gram_kl;
    input [3:0] entry;
    begin
      case (entry)
        4'd0: gram_kl = {2'd0, 2'd0};
        4'd1: gram_kl = {2'd0, 2'd1};
        4'd2: gram_kl = {2'd0, 2'd2};
        4'd3: gram_kl = {2'd0, 2'd3};
        4'd4: gram_kl = {2'd1, 2'd1};
        4'd5: gram_kl = {2'd1, 2'd2};
        4'd6: gram_kl = {2'd1, 2'd3};
        4'd7: gram_kl = {2'd2, 2'd2};
        4'd8: gram_kl = {2'd2, 2'd3};
        default: gram_kl = {2'd3, 2'd3};
      endcase
    end
  endfunction

  function [2:0] first_set;
    input [7:0] mask;
    integer k;
    begin
      first_set = 3'd0;
      for (k = 7; k >= 0; k = k - 1) begin
        if (mask[k]) first_set = k[2:0];
      end
    end
  endfunction

  // STATE
  reg     [3:0] seq_state;
  reg     [1:0] seq_scale_state;
  reg     [6:0] seq_piv_q;
  reg     [5:0] seq_lo          [0:7];
  reg     [5:0] seq_hi          [0:7];
  reg     [7:0] seq_mask_a;
  reg     [7:0] seq_mask_b;
  reg     [7:0] seq_mask_back;
  reg     [5:0] seq_back_q;
  reg     [2:0] seq_range;
  reg     [5:0] seq_t;
  reg     [2:0] seq_row;
  reg     [2:0] seq_col;
  reg     [1:0] seq_count;
  reg           seq_beam;
  reg     [2:0] seq_scale_row;

  // SWEEP BOUNDS
  // Range 2m covers the pairs (t, t + s) and range 2m + 1 the wrapped pairs
  // (t, t + s - 64) of distance slot m, each over the t whose indices both lie
  // at or above the pivot.
  reg     [5:0] bound_lo        [0:7];
  reg     [5:0] bound_hi        [0:7];
  reg     [7:0] bound_ne_a;
  reg     [7:0] bound_ne_b;
  reg     [7:0] bound_back;
  integer       slot;
  reg     [7:0] dist_w;
  reg     [7:0] lo_w;
  reg     [7:0] hi_w;
  reg     [7:0] row_w;

  localparam [7:0] LAST = 8'd63;
  localparam [7:0] SIZE = 8'd64;
  localparam [7:0] HALF = 8'd32;

  always @(*) begin
    for (slot = 0; slot < 4; slot = slot + 1) begin
      dist_w = {2'b00, distance(slot[1:0])};
      lo_w = {1'b0, seq_piv};
      hi_w = LAST - dist_w;
      bound_lo[2*slot] = lo_w[5:0];
      bound_hi[2*slot] = hi_w[5:0];
      bound_ne_a[2*slot] = (lo_w <= hi_w) & (seq_piv != 7'd0);
      bound_ne_b[2*slot] = (lo_w + 8'd1 <= hi_w) & (seq_piv != 7'd0);
      lo_w = {1'b0, seq_piv} + SIZE - dist_w;
      bound_lo[2*slot+1] = lo_w[5:0];
      bound_hi[2*slot+1] = LAST[5:0];
      bound_ne_a[2*slot+1] = (lo_w <= LAST) & (dist_w != HALF) & (seq_piv != 7'd0);
      bound_ne_b[2*slot+1] = (lo_w + 8'd1 <= LAST) & (dist_w != HALF) & (seq_piv != 7'd0);
      // back substitution of row i: pair (i - s, i) and wrapped pair (i, i + s - 64)
      row_w = {2'b00, seq_back_row};
      bound_back[slot] = (row_w >= dist_w);
      bound_back[slot+4] = (row_w + dist_w >= SIZE) & (dist_w != HALF);
    end
  end

  // OWN ROWS
  // Rows p = 8 r + LANE. The first row above the pivot and whether the pivot row
  // itself belongs to this lane.
  localparam [6:0] LANE_7 = LANE[6:0];
  localparam [6:0] N_7 = N[6:0];
  wire [6:0] own_pivot_row = {1'b0, seq_piv_q[5:3], LANE_ID[2:0]};
  wire       own_pivot = (seq_piv_q < N_7) & (own_pivot_row == seq_piv_q);
  // The low bits of the offset only pick the element inside a row group.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [7:0] own_offset = {1'b0, seq_piv_q} - {1'b0, LANE_7};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [6:0] own_first_row = own_offset[7] ? 7'd0 : {3'b000, own_offset[6:3]} + 7'd1;
  wire       own_rows = (own_first_row < 7'd8);

  // NEXT PHASE
  // Empty phases are skipped in the same cycle, so a sweep carries no idle slot.
  function [3:0] next_phase;
    input [3:0] from;
    input has_a_mat;
    input has_b_mat;
    input has_rows;
    input has_gram;
    begin
      next_phase = ST_END;
      if (has_gram && from < ST_B_GRAM) next_phase = ST_B_GRAM;
      if (has_rows && from < ST_B_DIAG) next_phase = ST_B_DIAG;
      if (has_b_mat && from < ST_B_MAT) next_phase = ST_B_MAT;
      if (has_a_mat && from < ST_A_MAT) next_phase = ST_A_MAT;
    end
  endfunction

  wire        has_gram = (seq_piv_q != 0);

  // ISSUE LOGIC
  reg         iss_valid;
  reg         iss_ram_rd;
  reg         iss_rhs_rd;
  reg  [ 7:0] iss_ram_addr;
  reg  [ 5:0] iss_rhs_addr;
  reg         iss_acc_ram;
  reg         iss_acc_rhs;
  reg         iss_x_rhs;
  reg         iss_y_ram;
  reg         iss_conj;
  reg         iss_wr_ram;
  reg         iss_wr_rhs;
  reg  [12:0] iss_tag;
  reg  [27:0] iss_sel;
  reg         scale_turn;

  reg  [ 1:0] acc_src;
  reg         acc_beam;
  reg  [ 5:0] acc_idx;
  reg  [ 2:0] y_src;
  reg  [ 5:0] y_idx;
  reg  [ 2:0] x_src;
  reg  [ 5:0] x_idx;
  reg         x_beam;
  reg  [ 3:0] tag_kind;
  reg  [ 5:0] tag_idx;
  reg         tag_aux;
  reg         tag_conj;
  reg         tag_beam;

  reg  [ 5:0] mat_s;
  reg  [ 5:0] mat_t;
  reg  [ 5:0] mat_q;
  reg  [ 5:0] row_p;
  reg  [ 4:0] gram_e;
  reg  [ 3:0] gram_local;
  reg  [ 3:0] gram_pair;
  reg  [ 5:0] back_p;
  reg  [ 5:0] back_t;

  always @(*) begin
    iss_valid = 1'b0;
    iss_ram_rd = 1'b0;
    iss_rhs_rd = 1'b0;
    iss_ram_addr = 8'd0;
    iss_rhs_addr = 6'd0;
    iss_acc_ram = 1'b0;
    iss_acc_rhs = 1'b0;
    iss_x_rhs = 1'b0;
    iss_y_ram = 1'b0;
    iss_conj = 1'b0;
    iss_wr_ram = 1'b0;
    iss_wr_rhs = 1'b0;
    acc_src = ACC_ZERO;
    acc_beam = 1'b0;
    acc_idx = 6'd0;
    y_src = Y_A_CUR_NEG;
    y_idx = 6'd0;
    x_src = X_N_CUR;
    x_idx = 6'd0;
    x_beam = 1'b0;
    tag_kind = 4'd0;
    tag_idx = 6'd0;
    tag_aux = 1'b0;
    tag_conj = 1'b0;
    tag_beam = 1'b0;
    mat_s = distance(seq_range[2:1]);
    mat_t = (seq_state == ST_A_MAT) ? seq_lo[seq_range] : seq_t;
    mat_q = mat_t + mat_s;
    row_p = {seq_row, LANE_ID[2:0]};
    gram_e = LANE[4:0] + {seq_count, 3'b000};
    gram_local = (gram_e >= 10) ? gram_e[3:0] - 4'd10 : gram_e[3:0];
    gram_pair = gram_kl(gram_local);
    back_p = 6'd0;
    back_t = 6'd0;
    scale_turn = (seq_scale_state == SC_ROWS || seq_scale_state == SC_COL) &&
        !(seq_state == ST_A_DIAG || seq_state == ST_A_RHS || seq_state == ST_A_MAT);

    if (scale_turn) begin
      // scaling of the pivot column: n and zq of the next sweep
      iss_valid = 1'b1;
      acc_src = ACC_ZERO;
      y_src = Y_QN;
      if (seq_scale_state == SC_ROWS) begin
        x_src = X_A_NXT;
        x_idx = {seq_scale_row, LANE_ID[2:0]};
        tag_kind = K_SCN;
        tag_idx = x_idx;
      end else begin
        x_src = X_Z_NXT;
        x_idx = LANE_ID;
        tag_kind = K_SCZ;
        tag_idx = LANE_ID;
        tag_beam = LANE_ID[2];
      end
    end else begin
      case (seq_state)
        ST_A_DIAG, ST_B_DIAG: begin
          iss_valid = 1'b1;
          acc_src = ACC_D;
          acc_idx = (seq_state == ST_A_DIAG) ? seq_piv_q[5:0] : row_p;
          x_src = X_N_CUR;
          x_idx = acc_idx;
          y_src = Y_A_CUR_NEG;
          y_idx = acc_idx;
          iss_conj = 1'b1;
          tag_kind = K_DIAG;
          tag_idx = acc_idx;
          tag_aux = (seq_state == ST_A_DIAG);
        end
        ST_A_RHS, ST_B_RHS: begin
          iss_valid = 1'b1;
          row_p = (seq_state == ST_A_RHS) ? seq_piv_q[5:0] : row_p;
          iss_rhs_rd = 1'b1;
          iss_rhs_addr = {row_p[5:3], seq_col};
          iss_acc_rhs = 1'b1;
          iss_wr_rhs = 1'b1;
          x_src = X_N_CUR;
          x_idx = row_p;
          y_src = Y_Z_CUR_NEG;
          y_idx = {3'b000, seq_col};
          tag_kind = K_RHS;
          tag_idx = {3'b000, seq_col};
          tag_aux = (seq_state == ST_A_RHS);
          tag_beam = seq_col[2];
        end
        ST_A_MAT, ST_B_MAT: begin
          iss_valid = 1'b1;
          iss_ram_rd = 1'b1;
          iss_ram_addr = {seq_range[2:1], mat_t};
          iss_acc_ram = 1'b1;
          iss_wr_ram = 1'b1;
          x_src = X_N_CUR;
          x_idx = mat_t;
          y_src = Y_A_CUR_NEG;
          y_idx = mat_q;
          iss_conj = 1'b1;
          tag_kind = K_MAT;
          // the first element of a range is a pair of the next pivot column
          tag_aux = (seq_state == ST_A_MAT);
          tag_idx = seq_range[0] ? mat_t : mat_q;
          tag_conj = ~seq_range[0];
        end
        ST_B_GRAM: begin
          iss_valid = 1'b1;
          acc_src = ACC_G;
          acc_idx = {1'b0, gram_e};
          x_src = X_ZQ_CUR;
          x_idx = {3'b000, gram_e >= 10, gram_pair[1:0]};
          y_src = Y_Z_CUR;
          y_idx = {3'b000, gram_e >= 10, gram_pair[3:2]};
          iss_conj = 1'b1;
          tag_kind = K_GRAM;
          tag_idx = {1'b0, gram_e};
          tag_beam = (gram_e >= 10);
        end
        ST_TZG: begin
          // T[p] of beam b, constraint column c, over the eight own rows
          iss_valid = 1'b1;
          row_p = {seq_row, LANE_ID[2:0]};
          iss_rhs_rd = 1'b1;
          iss_rhs_addr = {seq_row, seq_beam, seq_count};
          iss_x_rhs = 1'b1;
          acc_src = (seq_count == 0) ? ACC_ZERO : ACC_T;
          acc_beam = seq_beam;
          acc_idx = row_p;
          y_src = Y_G_NEG;
          y_idx = {3'b000, seq_beam, seq_count};
          tag_kind = K_TACC;
          tag_idx = row_p;
          tag_beam = seq_beam;
        end
        ST_BACK: begin
          iss_valid = 1'b1;
          mat_s = distance(seq_range[1:0]);
          back_t = seq_range[2] ? seq_back_q : seq_back_q - mat_s;
          back_p = seq_range[2] ? seq_back_q + mat_s : back_t;
          iss_ram_rd = 1'b1;
          iss_ram_addr = {seq_range[1:0], back_t};
          iss_y_ram = 1'b1;
          iss_conj = seq_range[2];
          acc_src = ACC_T;
          acc_beam = seq_beam;
          acc_idx = back_p;
          x_src = X_W;
          x_beam = seq_beam;
          tag_kind = K_TACC;
          tag_idx = back_p;
          tag_beam = seq_beam;
        end
        default: begin
          iss_valid = 1'b0;
        end
      endcase
    end

    iss_tag = {tag_beam, tag_conj, tag_aux, tag_idx, tag_kind};
    iss_sel = {acc_src, acc_beam, acc_idx, y_src, y_idx, x_src, x_idx, x_beam};
  end

  // REGISTERED ISSUE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op_valid  <= 1'b0;
      op_ram_rd <= 1'b0;
      op_rhs_rd <= 1'b0;
    end else begin
      op_valid  <= iss_valid & ~seq_flush;
      op_ram_rd <= iss_ram_rd & iss_valid & ~seq_flush;
      op_rhs_rd <= iss_rhs_rd & iss_valid & ~seq_flush;
    end
  end

  always @(posedge clk) begin
    op_ram_addr <= iss_ram_addr;
    op_rhs_addr <= iss_rhs_addr;
    op_acc_ram <= iss_acc_ram;
    op_acc_rhs <= iss_acc_rhs;
    op_x_rhs <= iss_x_rhs;
    op_y_ram <= iss_y_ram;
    op_conj <= iss_conj;
    op_wr_ram <= iss_wr_ram;
    op_wr_rhs <= iss_wr_rhs;
    op_tag <= iss_tag;
    op_sel <= iss_sel;
  end

  // SEQUENCE
  wire    [7:0] mask_a_after = seq_mask_a & ~((8'd2 << seq_range) - 8'd1);
  wire    [7:0] mask_b_after = seq_mask_b & ~((8'd2 << seq_range) - 8'd1);
  wire    [7:0] mask_back_after = seq_mask_back & ~((8'd2 << seq_range) - 8'd1);
  wire          has_a_mat = |seq_mask_a;
  wire          has_b_mat = |seq_mask_b;

  // Priority picks and phase choices, kept out of the clocked block.
  wire    [2:0] first_a = first_set(seq_mask_a);
  wire    [2:0] first_b = first_set(seq_mask_b);
  wire    [2:0] first_a_after = first_set(mask_a_after);
  wire    [2:0] first_b_after = first_set(mask_b_after);
  wire    [2:0] first_back_after = first_set(mask_back_after);
  wire    [2:0] first_bound_a = first_set(bound_ne_a);
  wire    [2:0] first_bound_back = first_set(bound_back);
  wire    [5:0] lo_first_a = seq_lo[first_a];
  wire    [5:0] lo_first_b = seq_lo[first_b];
  wire    [5:0] lo_first_b_after = seq_lo[first_b_after];
  wire    [3:0] next_from_start = next_phase(ST_A_DIAG, has_a_mat, has_b_mat, own_rows, has_gram);
  wire    [3:0] next_after_a_rhs = next_phase(ST_A_RHS, has_a_mat, has_b_mat, own_rows, has_gram);
  wire    [3:0] next_after_a_mat = next_phase(ST_A_MAT, 1'b0, has_b_mat, own_rows, has_gram);
  wire    [3:0] next_after_b_mat = next_phase(ST_B_MAT, 1'b0, 1'b0, own_rows, has_gram);
  wire    [3:0] next_after_b_rhs = next_phase(ST_B_RHS, 1'b0, 1'b0, 1'b0, has_gram);
  integer       k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_state <= ST_IDLE;
      seq_scale_state <= SC_NONE;
      seq_piv_q <= 7'd0;
      seq_mask_a <= 8'd0;
      seq_mask_b <= 8'd0;
      seq_mask_back <= 8'd0;
      seq_back_q <= 6'd0;
      seq_range <= 3'd0;
      seq_t <= 6'd0;
      seq_row <= 3'd0;
      seq_col <= 3'd0;
      seq_count <= 2'd0;
      seq_beam <= 1'b0;
      seq_scale_row <= 3'd0;
      for (k = 0; k < 8; k = k + 1) begin
        seq_lo[k] <= 6'd0;
        seq_hi[k] <= 6'd0;
      end
    end else if (seq_flush) begin
      seq_state <= ST_IDLE;
      seq_scale_state <= SC_NONE;
    end else if (seq_sweep_start) begin
      seq_piv_q <= seq_piv;
      for (k = 0; k < 8; k = k + 1) begin
        seq_lo[k] <= bound_lo[k];
        seq_hi[k] <= bound_hi[k];
      end
      seq_mask_a <= bound_ne_a;
      seq_mask_b <= bound_ne_b;
      seq_range <= first_bound_a;
      seq_col <= 3'd0;
      seq_count <= 2'd0;
      seq_scale_state <= (seq_piv < N_7) ? SC_WAIT : SC_NONE;
      seq_state <= ST_START;
    end else if (seq_tzg_start) begin
      seq_state <= ST_TZG;
      seq_row   <= 3'd0;
      seq_beam  <= 1'b0;
      seq_count <= 2'd0;
    end else if (seq_back_start) begin
      seq_back_q <= seq_back_row;
      seq_mask_back <= bound_back;
      seq_range <= first_bound_back;
      seq_beam <= 1'b0;
      seq_state <= (|bound_back) ? ST_BACK : ST_END;
    end else begin
      // SCALING
      case (seq_scale_state)
        SC_WAIT: begin
          if (seq_scale_go) begin
            if (own_first_row < 7'd8) begin
              seq_scale_state <= SC_ROWS;
              seq_scale_row   <= own_first_row[2:0];
            end else begin
              seq_scale_state <= SC_COL;
            end
          end
        end
        SC_ROWS: begin
          if (scale_turn) begin
            if (seq_scale_row == 3'd7) begin
              seq_scale_state <= SC_COL;
            end
            seq_scale_row <= seq_scale_row + 3'd1;
          end
        end
        SC_COL: begin
          if (scale_turn) begin
            seq_scale_state <= SC_NONE;
          end
        end
        default: begin
          seq_scale_state <= SC_NONE;
        end
      endcase

      // MAIN STREAM
      if (!scale_turn) begin
        case (seq_state)
          ST_START: begin
            seq_row <= own_first_row[2:0];
            seq_t   <= lo_first_b + 6'd1;
            if (seq_piv_q == 0) begin
              seq_state <= ST_END;
            end else if (own_pivot) begin
              seq_state <= ST_A_DIAG;
            end else begin
              seq_state <= next_from_start;
              if (!has_a_mat) begin
                seq_range <= first_b;
              end
            end
          end
          ST_A_DIAG: begin
            seq_state <= ST_A_RHS;
            seq_col   <= 3'd0;
          end
          ST_A_RHS: begin
            seq_col <= seq_col + 3'd1;
            if (seq_col == 3'd7) begin
              seq_state <= next_after_a_rhs;
              seq_range <= has_a_mat ? first_a : first_b;
              seq_t <= has_a_mat ? lo_first_a : lo_first_b + 6'd1;
              seq_row <= own_first_row[2:0];
            end
          end
          ST_A_MAT: begin
            if (|mask_a_after) begin
              seq_range <= first_a_after;
            end else begin
              seq_state <= next_after_a_mat;
              seq_range <= first_b;
              seq_t <= lo_first_b + 6'd1;
              seq_row <= own_first_row[2:0];
              seq_col <= 3'd0;
            end
          end
          ST_B_MAT: begin
            if (seq_t == seq_hi[seq_range]) begin
              if (|mask_b_after) begin
                seq_range <= first_b_after;
                seq_t <= lo_first_b_after + 6'd1;
              end else begin
                seq_state <= next_after_b_mat;
              end
            end else begin
              seq_t <= seq_t + 6'd1;
            end
          end
          ST_B_DIAG: begin
            seq_row <= seq_row + 3'd1;
            if (seq_row == 3'd7) begin
              seq_state <= ST_B_RHS;
              seq_row   <= own_first_row[2:0];
              seq_col   <= 3'd0;
            end
          end
          ST_B_RHS: begin
            seq_col <= seq_col + 3'd1;
            if (seq_col == 3'd7) begin
              seq_row <= seq_row + 3'd1;
              if (seq_row == 3'd7) begin
                seq_state <= next_after_b_rhs;
                seq_count <= 2'd0;
              end
            end
          end
          ST_B_GRAM: begin
            seq_count <= seq_count + 2'd1;
            if (seq_count == GRAM_LAST) begin
              seq_state <= ST_END;
            end
          end
          ST_TZG: begin
            seq_row <= seq_row + 3'd1;
            if (seq_row == 3'd7) begin
              seq_beam <= ~seq_beam;
              if (seq_beam) begin
                seq_count <= seq_count + 2'd1;
                if (seq_count == 2'd3) begin
                  seq_state <= ST_END;
                end
              end
            end
          end
          ST_BACK: begin
            seq_beam <= ~seq_beam;
            if (seq_beam) begin
              if (|mask_back_after) begin
                seq_range <= first_back_after;
              end else begin
                seq_state <= ST_END;
              end
            end
          end
          default: begin
            seq_state <= seq_state;
          end
        endcase
      end
    end
  end

  assign seq_done = (seq_state == ST_END || seq_state == ST_IDLE) &&
      (seq_scale_state == SC_NONE) && !op_valid;

endmodule
