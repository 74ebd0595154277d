// APB4 register file, interrupt and host ports to the weight bank and solver.
module ayb_regs (
    input  wire         clk,
    input  wire         rst_n,
    // APB4
    input  wire         psel,
    input  wire         penable,
    input  wire         pwrite,
    input  wire [ 15:0] paddr,
    input  wire [ 31:0] pwdata,
    input  wire [  3:0] pstrb,
    input  wire [  2:0] pprot,
    output reg  [ 31:0] prdata,
    output reg          pready,
    output reg          pslverr,
    output wire         irq,
    // SETTINGS
    output wire [511:0] reg_cal,
    output wire [ 95:0] reg_align,
    output reg  [  1:0] reg_beam_enable,
    output reg  [  1:0] reg_beam_adaptive,
    output reg  [  9:0] reg_win_interval,
    output reg  [ 14:0] reg_swap_offset,
    output reg  [ 31:0] reg_loading,
    output reg          reg_run,
    output reg          reg_single,
    output reg          reg_abort,
    // WEIGHT BANK HOST PORT
    output wire         reg_wb_sel,
    output wire         reg_wb_write,
    output wire [ 15:0] reg_wb_addr,
    output wire [ 31:0] reg_wb_wdata,
    output wire [  3:0] reg_wb_strb,
    input  wire         wb_reg_ready,
    input  wire         wb_reg_err,
    input  wire [ 31:0] wb_reg_rdata,
    // SOLVER HOST PORT
    output wire         reg_sol_sel,
    output wire         reg_sol_write,
    output wire [ 15:0] reg_sol_addr,
    output wire [ 31:0] reg_sol_wdata,
    output wire [  3:0] reg_sol_strb,
    input  wire         sol_reg_ready,
    input  wire         sol_reg_err,
    input  wire [ 31:0] sol_reg_rdata,
    // INGEST AND COMBINER EVENTS
    input  wire         ing_mismatch_s1,
    input  wire [ 15:0] ing_sat_evt,
    input  wire [  1:0] cmb_overflow_evt,
    // WEIGHT BANK STATUS
    input  wire [  1:0] wb_live,
    input  wire [  1:0] wb_armed,
    input  wire [  1:0] wb_auto_pending,
    input  wire [  1:0] wb_shadow_busy,
    input  wire [  1:0] wb_swap_evt,
    input  wire [  1:0] wb_late_evt,
    input  wire [  1:0] wb_discard_evt,
    input  wire [  1:0] wb_arm_cancel_evt,
    // COVARIANCE STATUS
    input  wire         cov_win_end_s2,
    input  wire [ 47:0] cov_win_end_index,
    input  wire         cov_window_active,
    input  wire         cov_readout_active,
    input  wire         cov_win_late_evt,
    // SOLVER STATUS
    input  wire         sol_busy,
    input  wire         sol_writing,
    input  wire [ 31:0] sol_status,
    input  wire [ 31:0] sol_cycles,
    input  wire [  1:0] sol_ttd_equal,
    input  wire [  1:0] sol_commit_busy,
    input  wire         sol_done_evt,
    input  wire         sol_fault_evt,
    input  wire [  1:0] sol_beam_fault_evt,
    input  wire [  1:0] sol_commit_evt,
    input  wire         sol_abort_done_evt
);

  // The shared include files hold constants of every unit.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_regmap.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam integer WORD_W = AYB_APB_DATA_W;
  localparam integer STRB_W = WORD_W / 8;
  localparam [STRB_W-1:0] STRB_ALL = {STRB_W{1'b1}};
  localparam integer ELEM_IDX_LSB = 3;  // 8-byte element stride
  localparam integer ELEM_IDX_W = 4;
  localparam integer BEAM_OFF_W = 11;  // 2 KiB beam block
  localparam [15:0] BEAM_SPAN = 16'h0800;
  localparam [15:0] BEAM1_BASE = AYB_REG_BEAM_BASE * 2;
  localparam [15:0] ELEM_SPAN = 16'h0080;  // 16 elements of 8 bytes
  localparam [15:0] CFG_F_END = 16'h0060;  // end of the four CFG_F words
  localparam integer EVENT_W = AYB_INT_W;
  localparam integer WIN_END_HI_W = AYB_CNT_W - WORD_W;
  localparam integer BEAM_ST_W = AYB_BEAM_ST_SHADOW_BUSY_BIT + 1;
  localparam [AYB_WIN_INTERVAL_W-1:0] WIN_INTERVAL_MIN = AYB_WIN_INTERVAL_MIN[AYB_WIN_INTERVAL_W-1:0];
  localparam [AYB_WIN_INTERVAL_W-1:0] WIN_INTERVAL_RST = AYB_WIN_INTERVAL_RST[AYB_WIN_INTERVAL_W-1:0];
  localparam [AYB_SWAP_OFFSET_W-1:0] SWAP_OFFSET_MAX = AYB_SWAP_OFFSET_MAX[AYB_SWAP_OFFSET_W-1:0];

  // PPROT[2:1] (secure, instruction) carry no meaning for this block.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2:0] apb_prot_unused = pprot;
  /* verilator lint_on UNUSEDSIGNAL */

  // BYTE STROBES
  wire [WORD_W-1:0] apb_byte_mask = {{8{pstrb[3]}}, {8{pstrb[2]}}, {8{pstrb[1]}}, {8{pstrb[0]}}};
  wire apb_strb_none = (pstrb == {STRB_W{1'b0}});
  wire apb_strb_all = (pstrb == STRB_ALL);

  function [WORD_W-1:0] merge_bytes;
    input [WORD_W-1:0] old_value;
    input [WORD_W-1:0] new_value;
    input [WORD_W-1:0] byte_mask;
    begin
      merge_bytes = (old_value & ~byte_mask) | (new_value & byte_mask);
    end
  endfunction

  // ACCESS PHASE
  // An access is taken in one cycle and answered from flops. The request is
  // still on the bus while its answer is on the way, so the access phase is
  // masked in those cycles to keep it from being taken twice.
  reg apb_fetch_q;  // read data of a unit arrives
  reg apb_fetch_wb_q;
  reg apb_open_q;  // high from the second cycle out of reset

  wire apb_access = apb_open_q & psel & penable & ~pready & ~apb_fetch_q;
  wire apb_priv = pprot[0];
  wire apb_wr_refused = pwrite & ~apb_priv;

  // ADDRESS DECODE
  wire [15:0] addr_word = {paddr[15:2], 2'b00};

  wire is_id = (addr_word == AYB_REG_ID);
  wire is_version = (addr_word == AYB_REG_VERSION);
  wire is_engine_ctrl = (addr_word == AYB_REG_ENGINE_CTRL);
  wire is_engine_status = (addr_word == AYB_REG_ENGINE_STATUS);
  wire is_int_status = (addr_word == AYB_REG_INT_STATUS);
  wire is_int_enable = (addr_word == AYB_REG_INT_ENABLE);
  wire is_counter = (addr_word == AYB_REG_COUNTER_LO) | (addr_word == AYB_REG_COUNTER_HI);
  wire is_elem_sat = (addr_word == AYB_REG_ELEM_SAT);
  wire is_win_interval = (addr_word == AYB_REG_WIN_INTERVAL);
  wire is_swap_offset = (addr_word == AYB_REG_SWAP_OFFSET);
  wire is_loading = (addr_word == AYB_REG_LOADING);
  wire is_win_end_lo = (addr_word == AYB_REG_WIN_END_LO);
  wire is_win_end_hi = (addr_word == AYB_REG_WIN_END_HI);
  wire is_solve_status = (addr_word == AYB_REG_SOLVE_STATUS);
  wire is_solve_cycles = (addr_word == AYB_REG_SOLVE_CYCLES);

  wire elem_hit = (addr_word >= AYB_REG_ELEM_BASE) & (addr_word < AYB_REG_ELEM_BASE + ELEM_SPAN);
  wire [15:0] elem_off = addr_word - AYB_REG_ELEM_BASE;
  wire [ELEM_IDX_W-1:0] elem_index = elem_off[ELEM_IDX_LSB+:ELEM_IDX_W];
  wire [15:0] elem_reg = elem_off & (AYB_ELEM_STRIDE - 16'd1);
  wire is_cal = elem_hit & (elem_reg == AYB_ELEM_CAL);
  wire is_align = elem_hit & (elem_reg == AYB_ELEM_ALIGN);

  wire beam0_hit = (addr_word >= AYB_REG_BEAM_BASE) & (addr_word < AYB_REG_BEAM_BASE + BEAM_SPAN);
  wire beam1_hit = (addr_word >= BEAM1_BASE) & (addr_word < BEAM1_BASE + BEAM_SPAN);
  wire beam_hit = beam0_hit | beam1_hit;
  wire beam_index = beam1_hit;
  wire [15:0] beam_off = {{(16 - BEAM_OFF_W) {1'b0}}, addr_word[BEAM_OFF_W-1:0]};
  wire is_beam_ctrl = beam_hit & (beam_off == AYB_BEAM_CTRL);
  wire is_beam_status = beam_hit & (beam_off == AYB_BEAM_STATUS);

  // Beam offsets owned by the weight bank and by the configuration store
  wire beam_wb_hit = beam_hit & (((beam_off >= AYB_BEAM_ARM_LO) & (beam_off <= AYB_BEAM_LIVE_TTD_HI)) |
      ((beam_off >= AYB_BEAM_SHADOW_W) & (beam_off < AYB_BEAM_CFG_QW)));
  wire beam_sol_hit = beam_hit & (((beam_off >= AYB_BEAM_CFG_COMMIT) & (beam_off < CFG_F_END)) |
      (beam_off >= AYB_BEAM_CFG_QW));

  wire wb_hit = is_counter | beam_wb_hit;

  wire local_rw = is_engine_ctrl | is_int_status | is_int_enable | is_elem_sat |
      is_win_interval | is_swap_offset | is_loading | is_cal | is_align | is_beam_ctrl;
  wire local_ro = is_id | is_version | is_engine_status | is_win_end_lo | is_win_end_hi |
      is_solve_status | is_solve_cycles | is_beam_status;
  wire local_hit = local_rw | local_ro;

  // HOST PORTS
  // An unprivileged write is refused here and never reaches a unit.
  wire fwd_wb = wb_hit & ~apb_wr_refused;
  wire fwd_sol = beam_sol_hit & ~apb_wr_refused;

  assign reg_wb_sel = apb_access & fwd_wb;
  assign reg_wb_write = pwrite;
  assign reg_wb_addr = paddr;
  assign reg_wb_wdata = pwdata;
  assign reg_wb_strb = pstrb;

  assign reg_sol_sel = apb_access & fwd_sol;
  assign reg_sol_write = pwrite;
  assign reg_sol_addr = paddr;
  assign reg_sol_wdata = pwdata;
  assign reg_sol_strb = pstrb;

  // STORED REGISTERS
  reg [EVENT_W-1:0] int_status_q;
  reg [EVENT_W-1:0] int_enable_q;
  reg [AYB_NUM_ELEM-1:0] elem_sat_q;
  reg [WIN_END_HI_W-1:0] win_end_hi_q;

  // WRITE CHECKS
  // Fields take the strobed bytes of PWDATA and keep the others.
  wire [AYB_WIN_INTERVAL_W-1:0] win_interval_new =
      (reg_win_interval & ~apb_byte_mask[AYB_WIN_INTERVAL_W-1:0]) |
      (pwdata[AYB_WIN_INTERVAL_W-1:0] & apb_byte_mask[AYB_WIN_INTERVAL_W-1:0]);
  wire [AYB_SWAP_OFFSET_W-1:0] swap_offset_new =
      (reg_swap_offset & ~apb_byte_mask[AYB_SWAP_OFFSET_W-1:0]) |
      (pwdata[AYB_SWAP_OFFSET_W-1:0] & apb_byte_mask[AYB_SWAP_OFFSET_W-1:0]);
  wire [1:0] beam_ctrl_old = {reg_beam_adaptive[beam_index], reg_beam_enable[beam_index]};
  wire [1:0] beam_ctrl_new = (beam_ctrl_old & ~apb_byte_mask[1:0]) | (pwdata[1:0] & apb_byte_mask[1:0]);

  wire win_interval_bad = (win_interval_new < WIN_INTERVAL_MIN);
  wire swap_offset_bad = (swap_offset_new > SWAP_OFFSET_MAX);
  wire adaptive_set = beam_ctrl_new[AYB_BEAM_ADAPTIVE_BIT] & ~beam_ctrl_old[AYB_BEAM_ADAPTIVE_BIT];
  wire adaptive_bad = adaptive_set & ~sol_ttd_equal[beam_index];

  wire local_wr_value_err = ~apb_strb_none & ((is_engine_ctrl & ~apb_strb_all) |
      (is_win_interval & win_interval_bad) | (is_swap_offset & swap_offset_bad) |
      (is_beam_ctrl & adaptive_bad));

  wire local_err = ~local_hit | (pwrite & (~apb_priv | local_ro | local_wr_value_err));

  // COMPLETION
  wire fwd_access = fwd_wb | fwd_sol;
  wire fwd_ready = fwd_wb ? wb_reg_ready : sol_reg_ready;
  wire fwd_err = fwd_wb ? wb_reg_err : sol_reg_err;

  wire apb_take = apb_access & (fwd_access ? fwd_ready : 1'b1);
  wire apb_err = fwd_access ? fwd_err : local_err;

  // A read served by a unit completes when its registered data arrives.
  wire apb_fetch = apb_take & fwd_access & ~fwd_err & ~pwrite;
  wire apb_reply = apb_take & ~apb_fetch;

  // Local writes that change state: checked, privileged and with a strobe set
  wire local_wr = apb_access & ~fwd_access & pwrite & ~local_err & ~apb_strb_none;
  wire local_rd = apb_access & ~fwd_access & ~pwrite & ~local_err;

  wire wr_engine_ctrl = local_wr & is_engine_ctrl;
  wire wr_int_status = local_wr & is_int_status;
  wire wr_int_enable = local_wr & is_int_enable;
  wire wr_elem_sat = local_wr & is_elem_sat;
  wire wr_win_interval = local_wr & is_win_interval;
  wire wr_swap_offset = local_wr & is_swap_offset;
  wire wr_loading = local_wr & is_loading;
  wire wr_cal = local_wr & is_cal;
  wire wr_align = local_wr & is_align;
  wire wr_beam_ctrl = local_wr & is_beam_ctrl;
  wire rd_win_end_lo = local_rd & is_win_end_lo;

  // ENGINE CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_run    <= 1'b0;
      reg_single <= 1'b0;
      reg_abort  <= 1'b0;
    end else begin
      // A single window is taken only from an idle engine, and an abort or a
      // cleared RUN in the same write wins over it.
      reg_single <= wr_engine_ctrl & pwdata[AYB_ENG_SINGLE_BIT] & ~pwdata[AYB_ENG_ABORT_BIT] &
          ~pwdata[AYB_ENG_RUN_BIT] & ~reg_run & ~sol_busy;
      reg_abort <= wr_engine_ctrl & (pwdata[AYB_ENG_ABORT_BIT] |
                                     (reg_run & ~pwdata[AYB_ENG_RUN_BIT]));
      if (wr_engine_ctrl) begin
        reg_run <= pwdata[AYB_ENG_RUN_BIT];
      end
    end
  end

  // ENGINE SETTINGS
  wire [AYB_LOAD_W-1:0] loading_new = merge_bytes(reg_loading, pwdata, apb_byte_mask);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_win_interval <= WIN_INTERVAL_RST;
      reg_swap_offset  <= SWAP_OFFSET_MAX;  // reset at the limit
      reg_loading      <= {AYB_LOAD_W{1'b0}};
    end else begin
      if (wr_win_interval) begin
        reg_win_interval <= win_interval_new;
      end
      if (wr_swap_offset) begin
        reg_swap_offset <= swap_offset_new;
      end
      if (wr_loading) begin
        reg_loading <= loading_new;
      end
    end
  end

  // ELEMENT SETTINGS
  genvar e;
  generate
    for (e = 0; e < AYB_NUM_ELEM; e = e + 1) begin : g_elem
      reg [AYB_CPLX_W-1:0] cal_q;
      reg [AYB_ALIGN_W-1:0] align_q;
      wire [AYB_CPLX_W-1:0] cal_new = merge_bytes(cal_q, pwdata, apb_byte_mask);
      wire [AYB_ALIGN_W-1:0] align_new = (align_q & ~apb_byte_mask[AYB_ALIGN_W-1:0]) |
          (pwdata[AYB_ALIGN_W-1:0] & apb_byte_mask[AYB_ALIGN_W-1:0]);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          cal_q   <= AYB_CAL_RST;
          align_q <= {AYB_ALIGN_W{1'b0}};
        end else begin
          if (wr_cal && elem_index == e) begin
            cal_q <= cal_new;
          end
          if (wr_align && elem_index == e) begin
            align_q <= align_new;
          end
        end
      end

      assign reg_cal[AYB_CPLX_W*e+:AYB_CPLX_W] = cal_q;
      assign reg_align[AYB_ALIGN_W*e+:AYB_ALIGN_W] = align_q;
    end
  endgenerate

  // BEAM CONTROL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_beam_enable   <= 2'b00;
      reg_beam_adaptive <= 2'b00;
    end else if (wr_beam_ctrl) begin
      reg_beam_enable[beam_index]   <= beam_ctrl_new[AYB_BEAM_ENABLE_BIT];
      reg_beam_adaptive[beam_index] <= beam_ctrl_new[AYB_BEAM_ADAPTIVE_BIT];
    end
  end

  // INTERRUPT EVENTS
  wire [EVENT_W-1:0] int_event;
  assign int_event[AYB_INT_LANE_MISMATCH] = ing_mismatch_s1;
  assign int_event[AYB_INT_ELEM_SAT] = |ing_sat_evt;
  assign int_event[AYB_INT_BEAM0_OVERFLOW] = cmb_overflow_evt[0];
  assign int_event[AYB_INT_BEAM1_OVERFLOW] = cmb_overflow_evt[1];
  assign int_event[AYB_INT_BEAM0_SWAP] = wb_swap_evt[0];
  assign int_event[AYB_INT_BEAM1_SWAP] = wb_swap_evt[1];
  assign int_event[AYB_INT_BEAM0_LATE] = wb_late_evt[0];
  assign int_event[AYB_INT_BEAM1_LATE] = wb_late_evt[1];
  assign int_event[AYB_INT_WINDOW_END] = cov_win_end_s2;
  assign int_event[AYB_INT_SOLVE_DONE] = sol_done_evt;
  assign int_event[AYB_INT_SOLVE_FAULT] = sol_fault_evt;
  assign int_event[AYB_INT_BEAM0_FAULT] = sol_beam_fault_evt[0];
  assign int_event[AYB_INT_BEAM1_FAULT] = sol_beam_fault_evt[1];
  assign int_event[AYB_INT_BEAM0_DISCARD] = wb_discard_evt[0];
  assign int_event[AYB_INT_BEAM1_DISCARD] = wb_discard_evt[1];
  assign int_event[AYB_INT_BEAM0_ARM_CANCEL] = wb_arm_cancel_evt[0];
  assign int_event[AYB_INT_BEAM1_ARM_CANCEL] = wb_arm_cancel_evt[1];
  assign int_event[AYB_INT_BEAM0_COMMIT] = sol_commit_evt[0];
  assign int_event[AYB_INT_BEAM1_COMMIT] = sol_commit_evt[1];
  assign int_event[AYB_INT_ABORT_DONE] = sol_abort_done_evt;
  assign int_event[AYB_INT_WINDOW_LATE] = cov_win_late_evt;

  // STICKY STATUS
  // A clearing write and an event in the same cycle leave the bit set.
  wire [EVENT_W-1:0] int_clear = {EVENT_W{wr_int_status}} & pwdata[EVENT_W-1:0] &
      apb_byte_mask[EVENT_W-1:0];
  wire [AYB_NUM_ELEM-1:0] elem_sat_clear = {AYB_NUM_ELEM{wr_elem_sat}} &
      pwdata[AYB_NUM_ELEM-1:0] & apb_byte_mask[AYB_NUM_ELEM-1:0];

  wire [EVENT_W-1:0] int_enable_new = (int_enable_q & ~apb_byte_mask[EVENT_W-1:0]) |
      (pwdata[EVENT_W-1:0] & apb_byte_mask[EVENT_W-1:0]);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      int_status_q <= {EVENT_W{1'b0}};
      int_enable_q <= {EVENT_W{1'b0}};
      elem_sat_q   <= {AYB_NUM_ELEM{1'b0}};
    end else begin
      int_status_q <= (int_status_q & ~int_clear) | int_event;
      elem_sat_q   <= (elem_sat_q & ~elem_sat_clear) | ing_sat_evt;
      if (wr_int_enable) begin
        int_enable_q <= int_enable_new;
      end
    end
  end

  assign irq = |(int_status_q & int_enable_q);

  // WINDOW END LATCH
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_end_hi_q <= {WIN_END_HI_W{1'b0}};
    end else if (rd_win_end_lo) begin
      win_end_hi_q <= cov_win_end_index[AYB_CNT_W-1:WORD_W];
    end
  end

  // READ DATA
  wire [BEAM_ST_W-1:0] beam_status;
  assign beam_status[AYB_BEAM_ST_LIVE_BIT] = wb_live[beam_index];
  assign beam_status[AYB_BEAM_ST_ARMED_BIT] = wb_armed[beam_index];
  assign beam_status[AYB_BEAM_ST_AUTO_BIT] = wb_auto_pending[beam_index];
  assign beam_status[AYB_BEAM_ST_COMMIT_BIT] = sol_commit_busy[beam_index];
  assign beam_status[AYB_BEAM_ST_HOST_OWNS_BIT] = ~reg_beam_adaptive[beam_index];
  assign beam_status[AYB_BEAM_ST_SHADOW_BUSY_BIT] = wb_shadow_busy[beam_index];

  wire [3:0] engine_status;
  assign engine_status[AYB_ENG_ST_WINDOW_BIT]  = cov_window_active;
  assign engine_status[AYB_ENG_ST_READOUT_BIT] = cov_readout_active;
  assign engine_status[AYB_ENG_ST_SOLVE_BIT]   = sol_busy;
  assign engine_status[AYB_ENG_ST_WRITE_BIT]   = sol_writing;

  reg [WORD_W-1:0] local_rdata;

  always @(*) begin
    local_rdata = {WORD_W{1'b0}};
    if (addr_word < AYB_REG_ELEM_BASE) begin
      case (addr_word)
        AYB_REG_ID: local_rdata = AYB_ID_VALUE;
        AYB_REG_VERSION: local_rdata = AYB_VERSION_VALUE;
        AYB_REG_ENGINE_CTRL: local_rdata[AYB_ENG_RUN_BIT] = reg_run;
        AYB_REG_ENGINE_STATUS: local_rdata[3:0] = engine_status;
        AYB_REG_INT_STATUS: local_rdata[EVENT_W-1:0] = int_status_q;
        AYB_REG_INT_ENABLE: local_rdata[EVENT_W-1:0] = int_enable_q;
        AYB_REG_ELEM_SAT: local_rdata[AYB_NUM_ELEM-1:0] = elem_sat_q;
        AYB_REG_WIN_INTERVAL: local_rdata[AYB_WIN_INTERVAL_W-1:0] = reg_win_interval;
        AYB_REG_SWAP_OFFSET: local_rdata[AYB_SWAP_OFFSET_W-1:0] = reg_swap_offset;
        AYB_REG_LOADING: local_rdata = reg_loading;
        AYB_REG_WIN_END_LO: local_rdata = cov_win_end_index[WORD_W-1:0];
        AYB_REG_WIN_END_HI: local_rdata[WIN_END_HI_W-1:0] = win_end_hi_q;
        AYB_REG_SOLVE_STATUS: local_rdata = sol_status;
        AYB_REG_SOLVE_CYCLES: local_rdata = sol_cycles;
        default: local_rdata = {WORD_W{1'b0}};
      endcase
    end else if (is_cal) begin
      local_rdata = reg_cal[AYB_CPLX_W*elem_index+:AYB_CPLX_W];
    end else if (is_align) begin
      local_rdata[AYB_ALIGN_W-1:0] = reg_align[AYB_ALIGN_W*elem_index+:AYB_ALIGN_W];
    end else if (is_beam_ctrl) begin
      local_rdata[AYB_BEAM_ENABLE_BIT]   = reg_beam_enable[beam_index];
      local_rdata[AYB_BEAM_ADAPTIVE_BIT] = reg_beam_adaptive[beam_index];
    end else if (is_beam_status) begin
      local_rdata[BEAM_ST_W-1:0] = beam_status;
    end
  end

  // PORT OPENING
  // The port opens one cycle after reset from a flop of its own, so the reset
  // net reaches reset pins only and never enters the access logic as data.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_open_q <= 1'b0;
    end else begin
      apb_open_q <= 1'b1;
    end
  end

  // APB RESPONSE
  // Refused and write accesses return zero read data.
  wire [WORD_W-1:0] fwd_rdata_q = apb_fetch_wb_q ? wb_reg_rdata : sol_reg_rdata;
  wire [WORD_W-1:0] apb_rdata = apb_fetch_q ? fwd_rdata_q : local_rdata;
  wire apb_rdata_ok = apb_fetch_q | (apb_reply & ~apb_err & ~pwrite);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_fetch_q    <= 1'b0;
      apb_fetch_wb_q <= 1'b0;
      pready         <= 1'b0;
      pslverr        <= 1'b0;
      prdata         <= {WORD_W{1'b0}};
    end else begin
      apb_fetch_q <= apb_fetch;
      if (apb_fetch) begin
        apb_fetch_wb_q <= fwd_wb;
      end
      pready  <= apb_reply | apb_fetch_q;
      pslverr <= apb_reply & apb_err;
      prdata  <= apb_rdata_ok ? apb_rdata : {WORD_W{1'b0}};
    end
  end

endmodule
