// Solver input loading: covariance read-out and conversion, trace and loading, constraint prefetch.
module ayb_solver_load (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          load_flush,
    // READ-OUT
    input  wire          load_readout_start,
    input  wire [  31:0] load_ratio,
    output reg           sol_cov_rd_en,
    output reg  [   5:0] sol_cov_rd_row,
    output reg           sol_cov_release,
    input  wire          cov_rd_valid,
    input  wire [3167:0] cov_rd_data,
    output wire          load_readout_done,
    // PREFETCH
    input  wire          load_prefetch_start,
    output wire          load_prefetch_done,
    output reg           cfg_rd_en,
    output reg           cfg_rd_beam,
    output wire          cfg_rd_sel,
    output reg  [   7:0] cfg_rd_addr,
    input  wire [  31:0] cfg_rd_data,
    input  wire [   5:0] cfg_k,
    input  wire [ 255:0] cfg_f,
    output reg  [ 511:0] load_f,
    // LANE STORES
    output reg  [   7:0] load_ram_we,
    output reg  [   7:0] load_ram_addr,
    output reg  [ 511:0] load_ram_data,
    output reg  [   7:0] load_rhs_we,
    output reg  [   5:0] load_rhs_addr,
    output reg  [ 511:0] load_rhs_data,
    // COLUMN BUFFERS
    output reg  [   7:0] load_a_we,
    output reg  [  47:0] load_a_idx,
    output reg  [ 511:0] load_a_data,
    output reg           load_z_we,
    output reg  [   2:0] load_z_idx,
    output reg  [  63:0] load_z_data,
    output reg           load_d_we,
    output reg  [   5:0] load_d_idx,
    output reg  [  31:0] load_d_data,
    input  wire [2047:0] buf_d
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer LANES = 8;
  localparam integer ACC_W = AYB_ACC_W;
  localparam integer ENTRY_W = 2 * ACC_W;
  localparam integer CVT_LAT = AYB_FP_CVT_LAT;
  localparam integer CFG_LAT = 2;  // configuration store read latency
  localparam [8:0] READ_LAST = 9'd255;  // four passes of 64 rows
  localparam [8:0] DIAG_LAST = 9'd63;
  localparam [6:0] LOAD_LAST = 7'd63;
  localparam [9:0] PREFETCH_LAST = 10'd511;  // 2 beams x 4 columns x 64
  localparam signed [7:0] SCALE_R = -8'sd32;  // covariance sums to float
  localparam signed [7:0] SCALE_MEAN = -8'sd38;  // trace / 64 at the same scale
  localparam signed [7:0] SCALE_RATIO = -8'sd24;  // UQ8.24 loading ratio
  localparam signed [7:0] SCALE_C = -8'sd15;  // Q1.15 constraints
  localparam signed [7:0] SCALE_F = -8'sd14;  // Q2.14 responses
  localparam [63:0] CONJ_MASK = {1'b1, 63'd0};

  function [5:0] distance;
    input [2:0] lane;
    input [1:0] slot;
    begin
      case (slot)
        2'd0: distance = {3'b000, lane} + 6'd1;
        2'd1: distance = 6'd16 - {3'b000, lane};
        2'd2: distance = 6'd17 + {3'b000, lane};
        default: distance = 6'd32 - {3'b000, lane};
      endcase
    end
  endfunction

  // READ REQUESTS
  // Four passes over the rows, one distance slot per lane and pass. The diagonal
  // arrives in the first pass, so the loading is ready long before the sweeps.
  reg [8:0] rd_req_count;
  reg       rd_req_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_req_active  <= 1'b0;
      rd_req_count   <= 9'd0;
      sol_cov_rd_en  <= 1'b0;
      sol_cov_rd_row <= 6'd0;
    end else if (load_flush) begin
      rd_req_active <= 1'b0;
      sol_cov_rd_en <= 1'b0;
    end else begin
      sol_cov_rd_en <= 1'b0;
      if (load_readout_start) begin
        rd_req_active <= 1'b1;
        rd_req_count  <= 9'd0;
      end else if (rd_req_active) begin
        sol_cov_rd_en  <= 1'b1;
        sol_cov_rd_row <= rd_req_count[5:0];
        rd_req_count   <= rd_req_count + 9'd1;
        if (rd_req_count == READ_LAST) begin
          rd_req_active <= 1'b0;
        end
      end
    end
  end

  // RETURNS
  reg [8:0] rd_ret_count;
  reg rd_ret_active;
  wire [1:0] ret_pass = rd_ret_count[7:6];
  wire [5:0] ret_row = rd_ret_count[5:0];
  reg [CVT_LAT-1:0] ret_valid_pipe;
  reg [1:0] ret_pass_pipe[0:CVT_LAT-1];
  reg [5:0] ret_row_pipe[0:CVT_LAT-1];
  reg [27:0] trace_lo;
  reg [27:0] trace_hi;
  reg trace_carry;
  reg trace_fold;
  reg trace_ready;
  wire [55:0] trace_sum = {trace_hi, trace_lo};
  wire [55:0] trace_in = {{(56 - ACC_W) {cov_rd_data[ACC_W-1]}}, cov_rd_data[ACC_W-1:0]};
  wire trace_add = rd_ret_active & cov_rd_valid & (ret_pass == 2'd0);
  integer stage;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ret_count <= 9'd0;
      rd_ret_active <= 1'b0;
      sol_cov_release <= 1'b0;
      ret_valid_pipe <= {CVT_LAT{1'b0}};
      trace_fold <= 1'b0;
      trace_ready <= 1'b0;
    end else if (load_flush) begin
      rd_ret_active <= 1'b0;
      sol_cov_release <= 1'b0;
      ret_valid_pipe <= {CVT_LAT{1'b0}};
      trace_fold <= 1'b0;
      trace_ready <= 1'b0;
    end else begin
      sol_cov_release <= 1'b0;
      trace_fold <= 1'b0;
      trace_ready <= trace_fold;
      ret_valid_pipe <= {ret_valid_pipe[CVT_LAT-2:0], rd_ret_active & cov_rd_valid};
      if (load_readout_start) begin
        rd_ret_active <= 1'b1;
        rd_ret_count  <= 9'd0;
      end else if (rd_ret_active && cov_rd_valid) begin
        rd_ret_count <= rd_ret_count + 9'd1;
        if (rd_ret_count == DIAG_LAST) begin
          trace_fold <= 1'b1;
        end
        if (rd_ret_count == READ_LAST) begin
          rd_ret_active   <= 1'b0;
          sol_cov_release <= 1'b1;
        end
      end
    end
  end

  // TRACE
  // The 56-bit sum is kept as two 28-bit halves, and the carry of the low half
  // enters the high half one cycle later, so no add is wider than 28 bits. One
  // idle cycle after the last diagonal folds the final carry.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trace_lo <= 28'd0;
      trace_hi <= 28'd0;
      trace_carry <= 1'b0;
    end else if (load_readout_start) begin
      trace_lo <= 28'd0;
      trace_hi <= 28'd0;
      trace_carry <= 1'b0;
    end else begin
      {trace_carry, trace_lo} <= {1'b0, trace_lo} + {1'b0, trace_add ? trace_in[27:0] : 28'd0};
      trace_hi <= trace_hi + (trace_add ? trace_in[55:28] : 28'd0) + {27'd0, trace_carry};
    end
  end

  always @(posedge clk) begin
    ret_pass_pipe[0] <= ret_pass;
    ret_row_pipe[0]  <= ret_row;
    for (stage = 1; stage < CVT_LAT; stage = stage + 1) begin
      ret_pass_pipe[stage] <= ret_pass_pipe[stage-1];
      ret_row_pipe[stage]  <= ret_row_pipe[stage-1];
    end
  end

  // CONVERSION
  wire [511:0] cvt_out;
  wire [ 31:0] cvt_diag;
  genvar lane_g;
  generate
    for (lane_g = 0; lane_g < LANES; lane_g = lane_g + 1) begin : g_cvt
      wire [5:0] lane_dist = distance(lane_g[2:0], ret_pass);
      wire [ENTRY_W-1:0] lane_entry = cov_rd_data[ENTRY_W*lane_dist+:ENTRY_W];

      ayb_fp_from_fixed u_cvt_re (
          .clk  (clk),
          .value({{(56 - ACC_W) {lane_entry[ACC_W-1]}}, lane_entry[ACC_W-1:0]}),
          .scale(SCALE_R),
          .f    (cvt_out[64*lane_g+:32])
      );

      ayb_fp_from_fixed u_cvt_im (
          .clk  (clk),
          .value({{(56 - ACC_W) {lane_entry[ENTRY_W-1]}}, lane_entry[ENTRY_W-1:ACC_W]}),
          .scale(SCALE_R),
          .f    (cvt_out[64*lane_g+32+:32])
      );
    end
  endgenerate

  ayb_fp_from_fixed u_cvt_diag (
      .clk  (clk),
      .value({{(56 - ACC_W) {cov_rd_data[ACC_W-1]}}, cov_rd_data[ACC_W-1:0]}),
      .scale(SCALE_R),
      .f    (cvt_diag)
  );

  // STORE WRITES
  wire    [                       1:0] wr_pass = ret_pass_pipe[CVT_LAT-1];
  wire    [                       5:0] wr_row = ret_row_pipe[CVT_LAT-1];
  wire                                 wr_valid = ret_valid_pipe[CVT_LAT-1];
  integer                              lane;
  reg     [                       5:0] wr_dist;
  reg     [                       6:0] wr_sum;

  // LOADING
  reg     [                       2:0] ld_state;
  reg     [                       6:0] ld_count;
  reg     [CVT_LAT+AYB_FP_MUL_LAT-1:0] ld_wait;
  reg     [        AYB_FP_ADD_LAT-1:0] ld_add_pipe;
  reg     [                       5:0] ld_add_idx                           [0:AYB_FP_ADD_LAT-1];
  wire    [                      31:0] ld_mean;
  wire    [                      31:0] ld_ratio_f;
  wire    [                      31:0] ld_lambda;
  wire    [                      31:0] ld_sum;
  reg     [                      31:0] ld_lambda_q;
  localparam [2:0] LD_IDLE = 3'd0;
  localparam [2:0] LD_SCALE = 3'd1;
  localparam [2:0] LD_ADD = 3'd2;
  localparam [2:0] LD_DRAIN = 3'd3;
  localparam [2:0] LD_DONE = 3'd4;

  ayb_fp_from_fixed u_cvt_mean (
      .clk  (clk),
      .value(trace_sum),
      .scale(SCALE_MEAN),
      .f    (ld_mean)
  );

  ayb_fp_from_fixed u_cvt_ratio (
      .clk  (clk),
      .value({24'd0, load_ratio}),
      .scale(SCALE_RATIO),
      .f    (ld_ratio_f)
  );

  ayb_fp_mul u_mul_lambda (
      .clk(clk),
      .a  (ld_ratio_f),
      .b  (ld_mean),
      .p  (ld_lambda)
  );

  ayb_fp_add u_add_load (
      .clk(clk),
      .a  (buf_d[32*ld_count[5:0]+:32]),
      .b  (ld_lambda_q),
      .sub(1'b0),
      .s  (ld_sum)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ld_state <= LD_IDLE;
      ld_count <= 7'd0;
      ld_wait <= {(CVT_LAT + AYB_FP_MUL_LAT) {1'b0}};
      ld_add_pipe <= {AYB_FP_ADD_LAT{1'b0}};
      ld_lambda_q <= 32'd0;
    end else if (load_flush || load_readout_start) begin
      ld_state <= LD_IDLE;
      ld_add_pipe <= {AYB_FP_ADD_LAT{1'b0}};
    end else begin
      ld_add_pipe <= {ld_add_pipe[AYB_FP_ADD_LAT-2:0], ld_state == LD_ADD};
      ld_wait <= {ld_wait[CVT_LAT+AYB_FP_MUL_LAT-2:0], trace_ready};
      case (ld_state)
        LD_IDLE: begin
          if (trace_ready) begin
            ld_state <= LD_SCALE;
          end
        end
        LD_SCALE: begin
          // mean and ratio conversions, then the product
          if (ld_wait[CVT_LAT+AYB_FP_MUL_LAT-1]) begin
            ld_lambda_q <= ld_lambda;
            ld_count <= 7'd0;
            ld_state <= LD_ADD;
          end
        end
        LD_ADD: begin
          ld_count <= ld_count + 7'd1;
          if (ld_count == LOAD_LAST) begin
            ld_state <= LD_DRAIN;
          end
        end
        LD_DRAIN: begin
          if (ld_add_pipe == 0) begin
            ld_state <= LD_DONE;
          end
        end
        default: begin
          ld_state <= ld_state;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    ld_add_idx[0] <= ld_count[5:0];
    for (stage = 1; stage < AYB_FP_ADD_LAT; stage = stage + 1) begin
      ld_add_idx[stage] <= ld_add_idx[stage-1];
    end
  end

  assign load_readout_done = (ld_state == LD_DONE) && !rd_ret_active && (ret_valid_pipe == 0);

  // PREFETCH REQUESTS
  reg        pf_active;
  reg  [9:0] pf_count;
  reg        pf_f_pending;
  reg        pf_f_active;
  reg  [3:0] pf_f_count;
  wire       pf_beam = pf_count[8];
  wire [1:0] pf_col = pf_count[7:6];
  wire [2:0] pf_k = cfg_k[3*pf_beam+:3];
  wire       pf_used = ({1'b0, pf_col} < pf_k);
  localparam integer PF_LAT = 1 + CFG_LAT + CVT_LAT;  // request register, store, converter
  reg [PF_LAT-1:0] pf_valid_pipe;
  reg [PF_LAT-1:0] pf_zero_pipe;
  reg [8:0] pf_index_pipe[0:PF_LAT-1];
  reg [CVT_LAT-1:0] pff_valid_pipe;
  reg [2:0] pff_index_pipe[0:CVT_LAT-1];

  assign cfg_rd_sel = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pf_active <= 1'b0;
      pf_count <= 10'd0;
      pf_f_pending <= 1'b0;
      pf_f_active <= 1'b0;
      pf_f_count <= 4'd0;
      cfg_rd_en <= 1'b0;
      cfg_rd_beam <= 1'b0;
      cfg_rd_addr <= 8'd0;
      pf_valid_pipe <= {PF_LAT{1'b0}};
      pff_valid_pipe <= {CVT_LAT{1'b0}};
    end else if (load_flush) begin
      pf_active <= 1'b0;
      pf_f_pending <= 1'b0;
      pf_f_active <= 1'b0;
      cfg_rd_en <= 1'b0;
      pf_valid_pipe <= {PF_LAT{1'b0}};
      pff_valid_pipe <= {CVT_LAT{1'b0}};
    end else begin
      cfg_rd_en <= 1'b0;
      pf_valid_pipe <= {pf_valid_pipe[PF_LAT-2:0], pf_active};
      pff_valid_pipe <= {pff_valid_pipe[CVT_LAT-2:0], pf_f_active};
      if (load_prefetch_start) begin
        pf_active <= 1'b1;
        pf_count  <= 10'd0;
      end else if (pf_active) begin
        cfg_rd_en <= pf_used;
        cfg_rd_beam <= pf_beam;
        cfg_rd_addr <= {pf_col, pf_count[5:0]};
        pf_count <= pf_count + 10'd1;
        if (pf_count == PREFETCH_LAST) begin
          pf_active <= 1'b0;
          pf_f_pending <= 1'b1;
        end
      end else if (pf_f_pending) begin
        // the responses wait until the last constraint word has left the converters
        if (pf_valid_pipe == 0) begin
          pf_f_pending <= 1'b0;
          pf_f_active  <= 1'b1;
          pf_f_count   <= 4'd0;
        end
      end else if (pf_f_active) begin
        pf_f_count <= pf_f_count + 4'd1;
        if (pf_f_count == 4'd7) begin
          pf_f_active <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    pf_zero_pipe <= {pf_zero_pipe[PF_LAT-2:0], ~pf_used};
    pf_index_pipe[0] <= pf_count[8:0];
    pff_index_pipe[0] <= pf_f_count[2:0];
    for (stage = 1; stage < PF_LAT; stage = stage + 1) begin
      pf_index_pipe[stage] <= pf_index_pipe[stage-1];
    end
    for (stage = 1; stage < CVT_LAT; stage = stage + 1) begin
      pff_index_pipe[stage] <= pff_index_pipe[stage-1];
    end
  end

  assign load_prefetch_done = !pf_active && !pf_f_pending && !pf_f_active && (pf_valid_pipe == 0) &&
      (pff_valid_pipe == 0);

  // PREFETCH CONVERSION
  // The constraint words and then the eight responses share one converter pair.
  wire [2:0] pff_beam_col = pf_f_count[2:0];
  wire [31:0] pff_word = cfg_f[32*pff_beam_col+:32];
  wire [31:0] pf_word = pf_f_active ? pff_word : cfg_rd_data;
  wire signed [7:0] pf_scale = pf_f_active ? SCALE_F : SCALE_C;
  wire [31:0] pf_re;
  wire [31:0] pf_im;

  ayb_fp_from_fixed u_cvt_c_re (
      .clk  (clk),
      .value({{40{pf_word[15]}}, pf_word[15:0]}),
      .scale(pf_scale),
      .f    (pf_re)
  );

  ayb_fp_from_fixed u_cvt_c_im (
      .clk  (clk),
      .value({{40{pf_word[31]}}, pf_word[31:16]}),
      .scale(pf_scale),
      .f    (pf_im)
  );

  // Responses beyond K are zero.
  wire [2:0] pff_wr = pff_index_pipe[CVT_LAT-1];
  wire [2:0] pff_k = cfg_k[3*pff_wr[2]+:3];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_f <= 512'd0;
    end else if (pff_valid_pipe[CVT_LAT-1]) begin
      load_f[64*pff_wr+:64] <= ({1'b0, pff_wr[1:0]} < pff_k) ? {pf_im, pf_re} : 64'd0;
    end
  end

  // STORE WRITE PORTS
  wire [8:0] pf_wr_index = pf_index_pipe[PF_LAT-1];
  wire [5:0] pf_wr_row = pf_wr_index[5:0];

  always @(*) begin
    load_ram_we = 8'd0;
    load_ram_addr = {wr_pass, wr_row};
    load_ram_data = cvt_out;
    load_a_we = 8'd0;
    load_a_idx = 48'd0;
    load_a_data = 512'd0;
    for (lane = 0; lane < LANES; lane = lane + 1) begin
      wr_dist = distance(lane[2:0], wr_pass);
      wr_sum  = {1'b0, wr_row} + {1'b0, wr_dist};
      if (wr_valid && !(wr_dist == 6'd32 && wr_row[5])) begin
        load_ram_we[lane] = 1'b1;
        // pairs of index 0 form the first pivot column
        if (wr_row == 6'd0) begin
          load_a_we[lane] = 1'b1;
          load_a_idx[6*lane+:6] = wr_dist;
          load_a_data[64*lane+:64] = cvt_out[64*lane+:64] ^ CONJ_MASK;
        end else if (wr_sum == 7'd64) begin
          load_a_we[lane] = 1'b1;
          load_a_idx[6*lane+:6] = wr_row;
          load_a_data[64*lane+:64] = cvt_out[64*lane+:64];
        end
      end
    end

    load_d_we   = 1'b0;
    load_d_idx  = wr_row;
    load_d_data = cvt_diag;
    if (wr_valid && wr_pass == 2'd0) begin
      load_d_we = 1'b1;
    end else if (ld_add_pipe[AYB_FP_ADD_LAT-1]) begin
      load_d_we   = 1'b1;
      load_d_idx  = ld_add_idx[AYB_FP_ADD_LAT-1];
      load_d_data = ld_sum;
    end

    load_rhs_we = 8'd0;
    load_rhs_addr = {pf_wr_row[5:3], pf_wr_index[8:6]};
    load_rhs_data = {LANES{pf_zero_pipe[PF_LAT-1] ? 64'd0 : {pf_im, pf_re}}};
    load_z_we = 1'b0;
    load_z_idx = pf_wr_index[8:6];
    load_z_data = pf_zero_pipe[PF_LAT-1] ? 64'd0 : {pf_im, pf_re};
    if (pf_valid_pipe[PF_LAT-1]) begin
      load_rhs_we[pf_wr_row[2:0]] = 1'b1;
      load_z_we = (pf_wr_row == 6'd0);
    end
  end

endmodule
