// Solver column buffers, diagonal, Gram sums and back-substitution vectors with the lane operand muxes.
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

  // STORAGE
  reg [63:0] buf_a_cur[0:N-1];
  reg [63:0] buf_a_nxt[0:N-1];
  reg [63:0] buf_n_cur[0:N-1];
  reg [63:0] buf_n_nxt[0:N-1];
  reg [31:0] buf_diag[0:N-1];
  reg [63:0] buf_z_cur[0:7];
  reg [63:0] buf_z_nxt[0:7];
  reg [63:0] buf_zq_cur[0:7];
  reg [63:0] buf_zq_nxt[0:7];
  reg [63:0] buf_gram[0:31];  // 20 used, indexed by a 5-bit field
  reg [63:0] buf_vec0[0:N-1];
  reg [63:0] buf_vec1[0:N-1];

  // OPERAND MUXES
  integer lane;
  reg [SEL_W-1:0] sel;
  reg [511:0] pick_acc;
  reg [511:0] pick_x;
  reg [511:0] pick_y;

  always @(*) begin
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      sel = lane_sel[SEL_W*lane+:SEL_W];

      // x: {src, idx, beam} in sel[9:0]
      case (sel[9:7])
        X_N_CUR: pick_x[64*lane+:64] = buf_n_cur[sel[6:1]];
        X_A_NXT: pick_x[64*lane+:64] = buf_a_nxt[sel[6:1]];
        X_Z_NXT: pick_x[64*lane+:64] = buf_z_nxt[sel[3:1]];
        X_ZQ_CUR: pick_x[64*lane+:64] = buf_zq_cur[sel[3:1]];
        X_W: pick_x[64*lane+:64] = sel[0] ? back_w[127:64] : back_w[63:0];
        default: pick_x[64*lane+:64] = 64'd0;
      endcase

      // y: {src, idx} in sel[18:10]
      case (sel[18:16])
        Y_A_CUR_NEG: pick_y[64*lane+:64] = buf_a_cur[sel[15:10]] ^ NEG_MASK;
        Y_Z_CUR_NEG: pick_y[64*lane+:64] = buf_z_cur[sel[12:10]] ^ NEG_MASK;
        Y_Z_CUR: pick_y[64*lane+:64] = buf_z_cur[sel[12:10]];
        Y_QN: pick_y[64*lane+:64] = {32'd0, piv_q};
        Y_G_NEG: pick_y[64*lane+:64] = gram_g[64*sel[12:10]+:64] ^ NEG_MASK;
        default: pick_y[64*lane+:64] = 64'd0;
      endcase

      // acc: {src, beam, idx} in sel[27:19]
      case (sel[27:26])
        ACC_D:   pick_acc[64*lane+:64] = {32'd0, buf_diag[sel[24:19]]};
        ACC_G:   pick_acc[64*lane+:64] = buf_gram[sel[23:19]];
        ACC_T:   pick_acc[64*lane+:64] = sel[25] ? buf_vec1[sel[24:19]] : buf_vec0[sel[24:19]];
        default: pick_acc[64*lane+:64] = 64'd0;
      endcase
    end
  end

  always @(posedge clk) begin
    lane_acc <= pick_acc;
    lane_x   <= pick_x;
    lane_y   <= pick_y;
  end

  // RESULT WRITES
  // Every index has one writer per cycle by construction of the schedule.
  integer k;
  integer port;

  always @(posedge clk) begin
    if (buf_advance) begin
      for (k = 0; k < N; k = k + 1) begin
        buf_a_cur[k] <= buf_a_nxt[k];
        buf_n_cur[k] <= buf_n_nxt[k];
      end
      for (k = 0; k < 8; k = k + 1) begin
        buf_z_cur[k]  <= buf_z_nxt[k];
        buf_zq_cur[k] <= buf_zq_nxt[k];
      end
    end

    if (buf_gram_clear) begin
      for (k = 0; k < 32; k = k + 1) begin
        buf_gram[k] <= 64'd0;
      end
    end

    for (port = 0; port < LANES; port = port + 1) begin
      if (load_a_we[port]) begin
        buf_a_nxt[load_a_idx[6*port+:6]] <= load_a_data[64*port+:64];
      end
    end
    if (load_z_we) begin
      buf_z_nxt[load_z_idx] <= load_z_data;
    end
    if (load_d_we) begin
      buf_diag[load_d_idx] <= load_d_data;
    end
    if (piv_q_we) begin
      buf_diag[piv_q_idx] <= piv_q;
    end
    if (back_t_we) begin
      if (back_t_beam) begin
        buf_vec1[back_t_idx] <= back_t_data;
      end else begin
        buf_vec0[back_t_idx] <= back_t_data;
      end
    end

    for (port = 0; port < LANES; port = port + 1) begin
      if (res_valid[port]) begin
        case (res_tag[TAG_W*port+:4])
          K_MAT: begin
            if (res_tag[TAG_W*port+10]) begin
              buf_a_nxt[res_tag[TAG_W*port+4+:6]] <= res_tag[TAG_W*port+11] ?
                  (res_data[64*port+:64] ^ CONJ_MASK) : res_data[64*port+:64];
            end
          end
          K_DIAG: buf_diag[res_tag[TAG_W*port+4+:6]] <= res_data[64*port+:32];
          K_RHS: begin
            if (res_tag[TAG_W*port+10]) begin
              buf_z_nxt[res_tag[TAG_W*port+4+:3]] <= res_data[64*port+:64];
            end
          end
          K_GRAM: buf_gram[res_tag[TAG_W*port+4+:5]] <= res_data[64*port+:64];
          K_SCN:  buf_n_nxt[res_tag[TAG_W*port+4+:6]] <= res_data[64*port+:64];
          K_SCZ:  buf_zq_nxt[res_tag[TAG_W*port+4+:3]] <= res_data[64*port+:64];
          K_TACC: begin
            if (res_tag[TAG_W*port+12]) begin
              buf_vec1[res_tag[TAG_W*port+4+:6]] <= res_data[64*port+:64];
            end else begin
              buf_vec0[res_tag[TAG_W*port+4+:6]] <= res_data[64*port+:64];
            end
          end
          default: begin
          end
        endcase
      end
    end
  end

  // PIVOT HAND-OFF
  // The diagonal result of the next pivot index goes straight to the pivot unit.
  reg            pivot_hit;
  reg     [31:0] pivot_value;

  integer        source;

  always @(*) begin
    pivot_hit   = 1'b0;
    pivot_value = 32'd0;
    for (source = 0; source < LANES; source = source + 1) begin
      if (res_valid[source] && res_tag[TAG_W*source+:4] == K_DIAG && res_tag[TAG_W*source+10]) begin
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
  genvar entry;
  generate
    for (entry = 0; entry < N; entry = entry + 1) begin : g_read
      assign buf_d[32*entry+:32]  = buf_diag[entry];
      assign buf_t0[64*entry+:64] = buf_vec0[entry];
      assign buf_t1[64*entry+:64] = buf_vec1[entry];
    end
    for (entry = 0; entry < GRAM_E; entry = entry + 1) begin : g_gram
      assign buf_g[64*entry+:64] = buf_gram[entry];
    end
  endgenerate

endmodule
