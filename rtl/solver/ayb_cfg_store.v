// Pending and committed beam configurations of the adaptive engine.
module ayb_cfg_store (
    input  wire         clk,
    input  wire         rst_n,
    // HOST PORT
    input  wire         reg_sol_sel,
    input  wire         reg_sol_write,
    input  wire [ 15:0] reg_sol_addr,
    input  wire [ 31:0] reg_sol_wdata,
    input  wire [  3:0] reg_sol_strb,
    output wire         cfg_reg_ready,
    output wire         cfg_reg_err,
    output wire [ 31:0] cfg_reg_rdata,
    // ENGINE
    input  wire         eng_idle,
    input  wire [  3:0] cfg_point_age,    // clocks since the configuration point
    input  wire         cfg_apply_req,
    output wire         cfg_apply_done,
    input  wire         cfg_rd_en,
    input  wire         cfg_rd_beam,
    input  wire         cfg_rd_sel,
    input  wire [  7:0] cfg_rd_addr,
    output reg          cfg_rd_valid,
    output reg  [ 31:0] cfg_rd_data,
    // COMMITTED CONFIGURATION
    output wire [  5:0] cfg_k,
    output wire [255:0] cfg_f,
    output wire [127:0] cfg_ttd,
    output wire [ 11:0] cfg_shift,
    output wire [ 11:0] cfg_qexp,
    output wire [  1:0] cfg_ttd_equal,
    output wire [  1:0] cfg_commit_busy,
    output wire [  1:0] cfg_commit_evt
);

  // The shared include files hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = AYB_APB_DATA_W;
  localparam integer STRB_W = WORD_W / 8;
  localparam [STRB_W-1:0] STRB_ALL = {STRB_W{1'b1}};
  localparam integer K_W = 3;
  localparam [K_W-1:0] K_RST = 3'd1;
  localparam [K_W-1:0] K_MAX = 3'd4;
  localparam integer TTD_ALL_W = AYB_TTD_W * AYB_NUM_ELEM;  // 64
  localparam integer F_ALL_W = AYB_CPLX_W * AYB_MAX_CONS;  // 128
  localparam integer QW_ALL_W = AYB_CPLX_W * AYB_NUM_DOF;  // 2048
  localparam integer C_WORDS = AYB_NUM_DOF * AYB_MAX_CONS;  // 256
  localparam integer C_ADDR_W = 8;
  localparam integer COPY_CNT_W = C_ADDR_W + 1;
  localparam [COPY_CNT_W-1:0] COPY_LAST = C_WORDS[COPY_CNT_W-1:0];  // last write step
  localparam integer BEAM_OFF_W = 11;  // 2 KiB beam block
  localparam [15:0] BEAM_SPAN = 16'h0800;
  localparam [15:0] BEAM1_BASE = AYB_REG_BEAM_BASE * 2;
  localparam [15:0] CFG_F_END = 16'h0060;  // end of the four CFG_F words
  localparam integer F_IDX_W = 2;
  localparam integer AGE_W = 4;
  localparam [AGE_W-1:0] AGE_MAX = {AGE_W{1'b1}};
  localparam integer QW_IDX_W = 6;

  // PADDR[1:0] are ignored, as for every APB register of the block.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [1:0] host_byte_unused = reg_sol_addr[1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // ADDRESS DECODE
  wire [15:0] host_addr = {reg_sol_addr[15:2], 2'b00};
  wire host_beam0 = (host_addr >= AYB_REG_BEAM_BASE) & (host_addr < AYB_REG_BEAM_BASE + BEAM_SPAN);
  wire host_beam1 = (host_addr >= BEAM1_BASE) & (host_addr < BEAM1_BASE + BEAM_SPAN);
  wire host_beam = host_beam1;
  wire [15:0] host_off = {{(16 - BEAM_OFF_W) {1'b0}}, host_addr[BEAM_OFF_W-1:0]};
  wire host_block = host_beam0 | host_beam1;

  wire is_commit = host_block & (host_off == AYB_BEAM_CFG_COMMIT);
  wire is_k = host_block & (host_off == AYB_BEAM_CFG_K);
  wire is_scale = host_block & (host_off == AYB_BEAM_CFG_SCALE);
  wire is_ttd_lo = host_block & (host_off == AYB_BEAM_CFG_TTD_LO);
  wire is_ttd_hi = host_block & (host_off == AYB_BEAM_CFG_TTD_HI);
  wire is_f = host_block & (host_off >= AYB_BEAM_CFG_F) & (host_off < CFG_F_END);
  wire is_qw = host_block & (host_off >= AYB_BEAM_CFG_QW) & (host_off < AYB_BEAM_CFG_C);
  wire is_c = host_block & (host_off >= AYB_BEAM_CFG_C);

  wire is_flop_field = is_k | is_scale | is_ttd_lo | is_ttd_hi | is_f;
  wire is_ram_window = is_qw | is_c;
  wire is_pending = is_flop_field | is_ram_window;
  wire is_mapped = is_commit | is_pending;

  wire [F_IDX_W-1:0] host_f_index = host_off[2+:F_IDX_W];
  wire [QW_IDX_W-1:0] host_qw_index = host_off[2+:QW_IDX_W];
  wire [C_ADDR_W-1:0] host_c_addr = host_off[2+:C_ADDR_W];  // 64 j + i

  // BYTE STROBES
  wire [WORD_W-1:0] host_mask = {
    {8{reg_sol_strb[3]}}, {8{reg_sol_strb[2]}}, {8{reg_sol_strb[1]}}, {8{reg_sol_strb[0]}}
  };
  wire host_strb_none = (reg_sol_strb == {STRB_W{1'b0}});
  wire host_strb_all = (reg_sol_strb == STRB_ALL);

  function [WORD_W-1:0] merge_bytes;
    input [WORD_W-1:0] old_value;
    input [WORD_W-1:0] new_value;
    input [WORD_W-1:0] byte_mask;
    begin
      merge_bytes = (old_value & ~byte_mask) | (new_value & byte_mask);
    end
  endfunction

  function ttd_all_equal;
    input [TTD_ALL_W-1:0] ttd;
    integer e;
    begin
      ttd_all_equal = 1'b1;
      for (e = 1; e < AYB_NUM_ELEM; e = e + 1) begin
        if (ttd[AYB_TTD_W*e+:AYB_TTD_W] != ttd[AYB_TTD_W-1:0]) begin
          ttd_all_equal = 1'b0;
        end
      end
    end
  endfunction

  // BEAM STATE SEEN BY THE HOST PORT
  wire [AYB_NUM_BEAM-1:0] busy;
  wire [AYB_NUM_BEAM-1:0] pend_ttd_equal;
  wire [AYB_NUM_BEAM-1:0] ram_free;
  wire [K_W-1:0] pend_k[0:AYB_NUM_BEAM-1];
  wire [AYB_EXP_W-1:0] pend_qexp[0:AYB_NUM_BEAM-1];
  wire [AYB_SHIFT_W-1:0] pend_shift[0:AYB_NUM_BEAM-1];
  wire [TTD_ALL_W-1:0] pend_ttd[0:AYB_NUM_BEAM-1];
  wire [F_ALL_W-1:0] pend_f[0:AYB_NUM_BEAM-1];
  wire [QW_ALL_W-1:0] pend_qw[0:AYB_NUM_BEAM-1];
  wire [WORD_W-1:0] pend_c_rdata[0:AYB_NUM_BEAM-1];
  wire init_active;

  // HOST CHECKS
  wire [K_W-1:0] k_new = (pend_k[host_beam] & ~host_mask[K_W-1:0]) |
      (reg_sol_wdata[K_W-1:0] & host_mask[K_W-1:0]);
  wire k_bad = (k_new == {K_W{1'b0}}) | (k_new > K_MAX);
  wire commit_bad = ~host_strb_all |
      (reg_sol_wdata[0] & (busy[host_beam] | ~pend_ttd_equal[host_beam]));

  wire host_wr_err = ~host_strb_none & ((is_commit & commit_bad) | (is_pending & busy[host_beam]) |
      (is_ram_window & ~host_strb_all) | (is_k & k_bad));
  wire host_err = ~is_mapped | (reg_sol_write & host_wr_err);

  // RAM WINDOW HOLD
  // A window access waits while the clear after reset or a commit copy holds
  // that RAM. Writes do not wait for a copy because a copy always runs under
  // COMMIT_BUSY, which refuses them. A refused access never waits.
  wire host_hold = is_ram_window & ~host_err &
      (init_active | (~reg_sol_write & ~ram_free[host_beam]));

  assign cfg_reg_ready = reg_sol_sel & ~host_hold;
  assign cfg_reg_err   = cfg_reg_ready & host_err;

  wire host_wr = cfg_reg_ready & ~host_err & reg_sol_write & ~host_strb_none;
  wire host_rd = cfg_reg_ready & ~host_err & ~reg_sol_write;
  wire commit_req = host_wr & is_commit & reg_sol_wdata[0];

  // HOST READ DATA
  reg [WORD_W-1:0] host_rdata;

  always @(*) begin
    host_rdata = {WORD_W{1'b0}};
    if (is_k) begin
      host_rdata[K_W-1:0] = pend_k[host_beam];
    end else if (is_scale) begin
      host_rdata[AYB_SCALE_EXP_LSB+:AYB_EXP_W] = pend_qexp[host_beam];
      host_rdata[AYB_SCALE_SHIFT_LSB+:AYB_SHIFT_W] = pend_shift[host_beam];
    end else if (is_ttd_lo) begin
      host_rdata = pend_ttd[host_beam][WORD_W-1:0];
    end else if (is_ttd_hi) begin
      host_rdata = pend_ttd[host_beam][TTD_ALL_W-1:WORD_W];
    end else if (is_f) begin
      host_rdata = pend_f[host_beam][AYB_CPLX_W*host_f_index+:AYB_CPLX_W];
    end else if (is_qw) begin
      host_rdata = pend_qw[host_beam][AYB_CPLX_W*host_qw_index+:AYB_CPLX_W];
    end
  end

  // The register file takes the read data a cycle after the access. CFG_C data
  // comes straight from the RAM output, which is registered in the RAM.
  reg [WORD_W-1:0] host_rdata_q;
  reg host_rd_c_q;
  reg host_rd_beam_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      host_rdata_q   <= {WORD_W{1'b0}};
      host_rd_c_q    <= 1'b0;
      host_rd_beam_q <= 1'b0;
    end else if (host_rd) begin
      host_rdata_q   <= host_rdata;
      host_rd_c_q    <= is_c;
      host_rd_beam_q <= host_beam;
    end
  end

  assign cfg_reg_rdata = host_rd_c_q ? pend_c_rdata[host_rd_beam_q] : host_rdata_q;

  // CLEAR AFTER RESET
  // Both copies of C are written with zeros because the RAMs have no reset.
  reg [COPY_CNT_W-1:0] init_cnt_q;
  assign init_active = ~init_cnt_q[COPY_CNT_W-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_cnt_q <= {COPY_CNT_W{1'b0}};
    end else if (init_active) begin
      init_cnt_q <= init_cnt_q + 1'b1;
    end
  end

  // CONFIGURATION POINT
  wire [AYB_NUM_BEAM-1:0] take;
  reg apply_wait_q;

  // The engine's first constraint load may come straight after reset, so the
  // configuration point also waits for the clear of the constraint RAMs.
  assign cfg_apply_done = apply_wait_q & ~|take & ~init_active;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apply_wait_q <= 1'b0;
    end else begin
      apply_wait_q <= (apply_wait_q & ~cfg_apply_done) | cfg_apply_req;
    end
  end

  // ENGINE READ, FIRST STAGE
  reg                rd_valid_s1;
  reg                rd_beam_s1;
  reg                rd_sel_s1;
  reg [QW_IDX_W-1:0] rd_addr_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      rd_beam_s1  <= 1'b0;
      rd_sel_s1   <= 1'b0;
      rd_addr_s1  <= {QW_IDX_W{1'b0}};
    end else begin
      rd_valid_s1 <= cfg_rd_en;
      if (cfg_rd_en) begin
        rd_beam_s1 <= cfg_rd_beam;
        rd_sel_s1  <= cfg_rd_sel;
        rd_addr_s1 <= cfg_rd_addr[QW_IDX_W-1:0];
      end
    end
  end

  // PER BEAM STORE
  wire [QW_ALL_W-1:0] cmt_qw[0:AYB_NUM_BEAM-1];
  wire [WORD_W-1:0] cmt_c_rdata[0:AYB_NUM_BEAM-1];

  genvar b;
  genvar w;
  generate
    for (b = 0; b < AYB_NUM_BEAM; b = b + 1) begin : g_beam
      localparam [0:0] BEAM_ID = b;
      wire host_this = (host_beam == BEAM_ID);
      wire wr_k = host_wr & host_this & is_k;
      wire wr_scale = host_wr & host_this & is_scale;
      wire wr_ttd_lo = host_wr & host_this & is_ttd_lo;
      wire wr_ttd_hi = host_wr & host_this & is_ttd_hi;
      wire wr_f = host_wr & host_this & is_f;
      wire wr_qw = host_wr & host_this & is_qw;
      wire wr_c = host_wr & host_this & is_c;
      wire rd_c = host_rd & host_this & is_c;
      wire accept = commit_req & host_this;

      // Commit state
      reg busy_q;
      reg take_q;
      reg [AGE_W-1:0] accept_age_q;  // clocks since the commit was accepted
      reg copy_active_q;
      reg [COPY_CNT_W-1:0] copy_cnt_q;
      reg commit_evt_q;

      wire copy_start = busy_q & ~copy_active_q & ~init_active & (eng_idle | take_q);
      wire copy_last = copy_active_q & (copy_cnt_q == COPY_LAST);
      wire copy_rd = copy_start | (copy_active_q & ~copy_last);
      wire copy_wr = copy_active_q;
      wire [C_ADDR_W-1:0] copy_rd_addr = copy_start ? {C_ADDR_W{1'b0}} : copy_cnt_q[C_ADDR_W-1:0];
      wire [C_ADDR_W-1:0] copy_wr_addr = copy_cnt_q[C_ADDR_W-1:0] - 1'b1;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          busy_q        <= 1'b0;
          take_q        <= 1'b0;
          copy_active_q <= 1'b0;
          copy_cnt_q    <= {COPY_CNT_W{1'b0}};
          commit_evt_q  <= 1'b0;
          accept_age_q  <= AGE_MAX;
        end else begin
          commit_evt_q <= copy_last;
          if (accept) begin
            accept_age_q <= {{(AGE_W - 1) {1'b0}}, 1'b1};
          end else if (accept_age_q != AGE_MAX) begin
            accept_age_q <= accept_age_q + 1'b1;
          end
          if (copy_last) begin
            busy_q <= 1'b0;
          end else if (accept) begin
            busy_q <= 1'b1;
          end
          // The request comes a few cycles after its configuration point, so a
          // commit accepted since then is left for the next point. One whose
          // copy already runs is always taken, because the load must wait for it.
          if (copy_last) begin
            take_q <= 1'b0;
          end else if (cfg_apply_req) begin
            take_q <= busy_q & ((accept_age_q >= cfg_point_age) | copy_active_q | copy_start);
          end
          if (copy_start) begin
            copy_active_q <= 1'b1;
            copy_cnt_q    <= {{(COPY_CNT_W - 1) {1'b0}}, 1'b1};
          end else if (copy_last) begin
            copy_active_q <= 1'b0;
          end else if (copy_active_q) begin
            copy_cnt_q <= copy_cnt_q + 1'b1;
          end
        end
      end

      assign busy[b] = busy_q;
      assign take[b] = take_q;
      assign ram_free[b] = ~copy_active_q & ~copy_start;
      assign cfg_commit_busy[b] = busy_q;
      assign cfg_commit_evt[b] = commit_evt_q;

      // Pending and committed fields in flops
      reg [K_W-1:0] pend_k_q;
      reg [AYB_EXP_W-1:0] pend_qexp_q;
      reg [AYB_SHIFT_W-1:0] pend_shift_q;
      reg [TTD_ALL_W-1:0] pend_ttd_q;
      reg [K_W-1:0] cmt_k_q;
      reg [AYB_EXP_W-1:0] cmt_qexp_q;
      reg [AYB_SHIFT_W-1:0] cmt_shift_q;
      reg [TTD_ALL_W-1:0] cmt_ttd_q;

      wire [WORD_W-1:0] ttd_lo_new = merge_bytes(pend_ttd_q[WORD_W-1:0], reg_sol_wdata, host_mask);
      wire [WORD_W-1:0] ttd_hi_new = merge_bytes(
          pend_ttd_q[TTD_ALL_W-1:WORD_W], reg_sol_wdata, host_mask
      );
      wire [AYB_EXP_W-1:0] qexp_mask = host_mask[AYB_SCALE_EXP_LSB+:AYB_EXP_W];
      wire [AYB_SHIFT_W-1:0] shift_mask = host_mask[AYB_SCALE_SHIFT_LSB+:AYB_SHIFT_W];
      wire [AYB_EXP_W-1:0] qexp_new = (pend_qexp_q & ~qexp_mask) |
          (reg_sol_wdata[AYB_SCALE_EXP_LSB+:AYB_EXP_W] & qexp_mask);
      wire [AYB_SHIFT_W-1:0] shift_new = (pend_shift_q & ~shift_mask) |
          (reg_sol_wdata[AYB_SCALE_SHIFT_LSB+:AYB_SHIFT_W] & shift_mask);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          pend_k_q     <= K_RST;
          pend_qexp_q  <= {AYB_EXP_W{1'b0}};
          pend_shift_q <= {AYB_SHIFT_W{1'b0}};
          pend_ttd_q   <= {TTD_ALL_W{1'b0}};
        end else begin
          if (wr_k) begin
            pend_k_q <= k_new;
          end
          if (wr_scale) begin
            pend_qexp_q  <= qexp_new;
            pend_shift_q <= shift_new;
          end
          if (wr_ttd_lo) begin
            pend_ttd_q[WORD_W-1:0] <= ttd_lo_new;
          end
          if (wr_ttd_hi) begin
            pend_ttd_q[TTD_ALL_W-1:WORD_W] <= ttd_hi_new;
          end
        end
      end

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cmt_k_q     <= K_RST;
          cmt_qexp_q  <= {AYB_EXP_W{1'b0}};
          cmt_shift_q <= {AYB_SHIFT_W{1'b0}};
          cmt_ttd_q   <= {TTD_ALL_W{1'b0}};
        end else if (copy_last) begin
          cmt_k_q     <= pend_k_q;
          cmt_qexp_q  <= pend_qexp_q;
          cmt_shift_q <= pend_shift_q;
          cmt_ttd_q   <= pend_ttd_q;
        end
      end

      assign pend_k[b] = pend_k_q;
      assign pend_qexp[b] = pend_qexp_q;
      assign pend_shift[b] = pend_shift_q;
      assign pend_ttd[b] = pend_ttd_q;
      assign pend_ttd_equal[b] = ttd_all_equal(pend_ttd_q);

      assign cfg_k[K_W*b+:K_W] = cmt_k_q;
      assign cfg_qexp[AYB_EXP_W*b+:AYB_EXP_W] = cmt_qexp_q;
      assign cfg_shift[AYB_SHIFT_W*b+:AYB_SHIFT_W] = cmt_shift_q;
      assign cfg_ttd[TTD_ALL_W*b+:TTD_ALL_W] = cmt_ttd_q;
      assign cfg_ttd_equal[b] = ttd_all_equal(cmt_ttd_q);

      // Responses, one word each
      wire [F_ALL_W-1:0] pend_f_flat;
      wire [F_ALL_W-1:0] cmt_f_flat;
      wire [AYB_CPLX_W-1:0] f_new = merge_bytes(
          pend_f_flat[AYB_CPLX_W*host_f_index+:AYB_CPLX_W], reg_sol_wdata, host_mask
      );

      for (w = 0; w < AYB_MAX_CONS; w = w + 1) begin : g_f
        reg [AYB_CPLX_W-1:0] pend_word_q;
        reg [AYB_CPLX_W-1:0] cmt_word_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pend_word_q <= {AYB_CPLX_W{1'b0}};
            cmt_word_q  <= {AYB_CPLX_W{1'b0}};
          end else begin
            if (wr_f && host_f_index == w) begin
              pend_word_q <= f_new;
            end
            if (copy_last) begin
              cmt_word_q <= pend_word_q;
            end
          end
        end

        assign pend_f_flat[AYB_CPLX_W*w+:AYB_CPLX_W] = pend_word_q;
        assign cmt_f_flat[AYB_CPLX_W*w+:AYB_CPLX_W]  = cmt_word_q;
      end

      assign pend_f[b] = pend_f_flat;
      assign cfg_f[F_ALL_W*b+:F_ALL_W] = cmt_f_flat;

      // Quiescent weights in flops, one word each
      wire [QW_ALL_W-1:0] pend_qw_flat;
      wire [QW_ALL_W-1:0] cmt_qw_flat;

      for (w = 0; w < AYB_NUM_DOF; w = w + 1) begin : g_qw
        reg [AYB_CPLX_W-1:0] pend_word_q;
        reg [AYB_CPLX_W-1:0] cmt_word_q;

        always @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            pend_word_q <= {AYB_CPLX_W{1'b0}};
            cmt_word_q  <= {AYB_CPLX_W{1'b0}};
          end else begin
            if (wr_qw && host_qw_index == w) begin
              pend_word_q <= reg_sol_wdata;
            end
            if (copy_last) begin
              cmt_word_q <= pend_word_q;
            end
          end
        end

        assign pend_qw_flat[AYB_CPLX_W*w+:AYB_CPLX_W] = pend_word_q;
        assign cmt_qw_flat[AYB_CPLX_W*w+:AYB_CPLX_W]  = cmt_word_q;
      end

      assign pend_qw[b] = pend_qw_flat;
      assign cmt_qw[b]  = cmt_qw_flat;

      // Constraint RAMs
      // The clear after reset and the copy take the port before the host or the
      // engine. The engine never reads a beam while its copy runs.
      wire [C_ADDR_W-1:0] init_addr = init_cnt_q[C_ADDR_W-1:0];
      wire pend_ce = init_active | copy_rd | rd_c | wr_c;
      wire pend_we = init_active | wr_c;
      wire [C_ADDR_W-1:0] pend_addr = init_active ? init_addr : (copy_rd ? copy_rd_addr : host_c_addr);
      wire [WORD_W-1:0] pend_wdata = init_active ? {WORD_W{1'b0}} : reg_sol_wdata;
      wire [WORD_W-1:0] pend_rdata;

      wire eng_rd = cfg_rd_en & (cfg_rd_beam == BEAM_ID) & ~cfg_rd_sel;
      wire cmt_ce = init_active | copy_wr | eng_rd;
      wire cmt_we = init_active | copy_wr;
      wire [C_ADDR_W-1:0] cmt_addr = init_active ? init_addr :
          (copy_wr ? copy_wr_addr : cfg_rd_addr);
      wire [WORD_W-1:0] cmt_wdata = init_active ? {WORD_W{1'b0}} : pend_rdata;
      wire [WORD_W-1:0] cmt_rdata;

      ayb_ram_sp #(
          .DEPTH (C_WORDS),
          .ADDR_W(C_ADDR_W),
          .DATA_W(WORD_W)
      ) u_pend_c (
          .clk  (clk),
          .ce   (pend_ce),
          .we   (pend_we),
          .addr (pend_addr),
          .wdata(pend_wdata),
          .rdata(pend_rdata)
      );

      ayb_ram_sp #(
          .DEPTH (C_WORDS),
          .ADDR_W(C_ADDR_W),
          .DATA_W(WORD_W)
      ) u_cmt_c (
          .clk  (clk),
          .ce   (cmt_ce),
          .we   (cmt_we),
          .addr (cmt_addr),
          .wdata(cmt_wdata),
          .rdata(cmt_rdata)
      );

      assign pend_c_rdata[b] = pend_rdata;
      assign cmt_c_rdata[b]  = cmt_rdata;
    end
  endgenerate

  // ENGINE READ, SECOND STAGE
  wire [QW_ALL_W-1:0] rd_qw_beam = cmt_qw[rd_beam_s1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_rd_valid <= 1'b0;
      cfg_rd_data  <= {WORD_W{1'b0}};
    end else begin
      cfg_rd_valid <= rd_valid_s1;
      if (rd_valid_s1) begin
        cfg_rd_data <= rd_sel_s1 ? rd_qw_beam[AYB_CPLX_W*rd_addr_s1+:AYB_CPLX_W] :
            cmt_c_rdata[rd_beam_s1];
      end
    end
  end

endmodule
