// Weight normalization, constraint check, quiescent fallback and shadow bank writes of both beams.
module ayb_solver_write (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          wr_flush,
    input  wire          wr_start,
    output wire          wr_done,
    input  wire [   1:0] wr_part,            // beam still takes part
    input  wire [   1:0] wr_solve_fallback,  // fallback decided by the solve
    output wire [   1:0] wr_check_fault,
    input  wire [  13:0] back_exp_max,
    input  wire [   5:0] cfg_k,
    input  wire [ 255:0] cfg_f,
    input  wire [  11:0] cfg_shift,
    input  wire [  11:0] cfg_qexp,
    input  wire [ 127:0] cfg_ttd,
    input  wire [4095:0] buf_t0,
    input  wire [4095:0] buf_t1,
    // CONSTRAINT AND QUIESCENT READS
    output reg           wr_cfg_rd_en,
    output reg           wr_cfg_rd_beam,
    output reg           wr_cfg_rd_sel,
    output reg  [   7:0] wr_cfg_rd_addr,
    input  wire [  31:0] cfg_rd_data,
    // WEIGHT STORE
    output reg           wr_t_we,
    output reg           wr_t_beam,
    output reg  [   5:0] wr_t_idx,
    output reg  [  63:0] wr_t_data,
    // WEIGHT BANK
    input  wire [   1:0] wb_sol_hold,
    output reg           sol_wb_we,
    output reg           sol_wb_beam,
    output reg           sol_wb_meta,
    output reg  [   5:0] sol_wb_addr,
    output reg  [  31:0] sol_wb_wdata,
    output reg  [  63:0] sol_wb_ttd,
    output reg  [   1:0] sol_wb_done,
    output wire          wr_writing
);

  // Waiver: the shared headers hold constants for every unit, so most are unused here.
  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_params.vh"
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam [8:0] LAST_INDEX = AYB_NUM_DOF[8:0] - 9'd1;
  localparam [8:0] PASS_LAST = 9'd319;  // 256 constraint words, then 64 quiescent words
  localparam integer FIX_LAT = AYB_FP_TOFIX_LAT;
  localparam integer PASS_LAT = 1 + FIX_LAT;  // operand register and converter
  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_PASS = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_WRITE = 3'd3;
  localparam [2:0] ST_META = 3'd4;
  localparam [2:0] ST_NEXT = 3'd5;

  // EXPONENT
  // E = e - 62 for the largest exponent field e, and the converter shift is
  // 15 - E = 77 - e. A beam whose parts are all zero keeps E = 0.
  wire [6:0] exp_field0 = back_exp_max[6:0];
  wire [6:0] exp_field1 = back_exp_max[13:7];
  wire [5:0] beam_exp0 = (exp_field0 == 0) ? 6'd0 : exp_field0[5:0] - 6'd62;
  wire [5:0] beam_exp1 = (exp_field1 == 0) ? 6'd0 : exp_field1[5:0] - 6'd62;
  wire signed [7:0] fix_shift0 = (exp_field0 == 0) ? 8'sd0 : 8'sd77 - $signed({1'b0, exp_field0});
  wire signed [7:0] fix_shift1 = (exp_field1 == 0) ? 8'sd0 : 8'sd77 - $signed({1'b0, exp_field1});

  reg [2:0] wr_state;
  reg wr_beam;
  reg [8:0] wr_count;
  reg [PASS_LAT-1:0] pass_pipe;
  reg [8:0] pass_clock[0:PASS_LAT-1];
  reg wr_done_q;
  reg wr_writing_q;
  integer stage;

  // WEIGHT STORE WORD
  // One read of the store serves the pass and the write sequence. In the pass
  // it gives the float T[i] to the converters and later the stored W[i], and in
  // the writes the solved word in [31:0] or the quiescent word in [63:32].
  wire [63:0] entry_word = wr_beam ? buf_t1[64*wr_count[5:0]+:64] : buf_t0[64*wr_count[5:0]+:64];

  // PASS
  // Every beam runs the same pass, so the schedule does not depend on a fault.
  // Clock c of the pass reads configuration word c: C[i][k] at 64 k + i for
  // c < 256, then quiescent word c - 256. Its data, the converted W[i] of
  // c < 64 and the stored W[i] all reach stage PASS_LAT - 1 together.
  reg [63:0] conv_word;
  reg signed [7:0] conv_shift;
  wire [15:0] fix_re;
  wire [15:0] fix_im;
  reg [31:0] cfg_word_q;
  reg [31:0] stored_w[0:FIX_LAT-1];

  always @(posedge clk) begin
    conv_word   <= entry_word;
    conv_shift  <= wr_beam ? fix_shift1 : fix_shift0;
    cfg_word_q  <= cfg_rd_data;
    stored_w[0] <= conv_word[31:0];
    for (stage = 1; stage < FIX_LAT; stage = stage + 1) begin
      stored_w[stage] <= stored_w[stage-1];
    end
  end

  // The saturation flag is not used: with the shift above only a part that rounds
  // up to 2^15 can saturate.
  /* verilator lint_off PINCONNECTEMPTY */
  ayb_fp_to_fixed16 u_fix_re (
      .clk      (clk),
      .a        (conv_word[31:0]),
      .shift    (conv_shift),
      .q        (fix_re),
      .range_err()
  );

  ayb_fp_to_fixed16 u_fix_im (
      .clk      (clk),
      .a        (conv_word[63:32]),
      .shift    (conv_shift),
      .q        (fix_im),
      .range_err()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always @(posedge clk) begin
    pass_clock[0] <= wr_count;
    for (stage = 1; stage < PASS_LAT; stage = stage + 1) begin
      pass_clock[stage] <= pass_clock[stage-1];
    end
  end

  wire [8:0] pass_end = pass_clock[PASS_LAT-1];
  wire pass_convert = (pass_end[8:6] == 3'd0);
  wire pass_constraint = !pass_end[8];
  wire pass_quiescent = pass_end[8];
  wire [31:0] pass_w = pass_convert ? {fix_im, fix_re} : stored_w[FIX_LAT-1];

  // CONSTRAINT CHECK
  ayb_solver_check u_check (
      .clk        (clk),
      .rst_n      (rst_n),
      .check_flush(wr_flush),
      .check_clear(wr_start),
      .check_valid(pass_pipe[PASS_LAT-1] && pass_constraint),
      .check_beam (wr_beam),
      .check_col  (pass_end[7:6]),
      .check_row  (pass_end[5:0]),
      .check_c    (cfg_word_q),
      .check_w    (pass_w),
      .cfg_k      (cfg_k),
      .cfg_f      (cfg_f),
      .check_exp  ({beam_exp1, beam_exp0}),
      .check_fault(wr_check_fault)
  );

  // SEQUENCE
  // In ST_WRITE and ST_META the sequence loads the word that the bank port
  // carries in the next cycle, so it runs one cycle ahead of the port. A write
  // held by the bank stays on the port and stalls the sequence, and a write whose
  // beam has left is dropped by the bank, so the sequence moves to the next beam.
  wire [ 1:0] wr_fallback = wr_solve_fallback | wr_check_fault;
  wire        beam_part = wr_part[wr_beam];
  wire [ 5:0] beam_shift = cfg_shift[6*wr_beam+:6];
  wire [ 5:0] beam_eq = cfg_qexp[6*wr_beam+:6];
  wire [ 5:0] beam_e = wr_beam ? beam_exp1 : beam_exp0;
  wire [ 5:0] scale_e = wr_fallback[wr_beam] ? beam_eq : beam_e;
  wire [31:0] stored_word = wr_fallback[wr_beam] ? entry_word[63:32] : entry_word[31:0];

  wire        port_left = sol_wb_we && !wr_part[sol_wb_beam];
  wire        port_held = sol_wb_we && wb_sol_hold[sol_wb_beam] && !port_left;
  wire        port_taken = sol_wb_we && !wb_sol_hold[sol_wb_beam] && !port_left;
  wire        port_free = !port_left && !port_held;
  wire        issue = ((wr_state == ST_WRITE) || (wr_state == ST_META)) && beam_part && port_free;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_state <= ST_IDLE;
      wr_beam <= 1'b0;
      wr_count <= 9'd0;
      pass_pipe <= {PASS_LAT{1'b0}};
      wr_cfg_rd_en <= 1'b0;
      wr_cfg_rd_beam <= 1'b0;
      wr_cfg_rd_sel <= 1'b0;
      wr_cfg_rd_addr <= 8'd0;
    end else if (wr_flush) begin
      wr_state <= ST_IDLE;
      pass_pipe <= {PASS_LAT{1'b0}};
      wr_cfg_rd_en <= 1'b0;
    end else begin
      wr_cfg_rd_en <= 1'b0;
      pass_pipe <= {pass_pipe[PASS_LAT-2:0], wr_state == ST_PASS};
      case (wr_state)
        ST_IDLE: begin
          if (wr_start) begin
            wr_state <= ST_PASS;
            wr_beam  <= 1'b0;
            wr_count <= 9'd0;
          end
        end
        ST_PASS: begin
          // quiescent words sit at 0..63 of their own store
          wr_cfg_rd_en <= 1'b1;
          wr_cfg_rd_beam <= wr_beam;
          wr_cfg_rd_sel <= wr_count[8];
          wr_cfg_rd_addr <= wr_count[7:0];
          wr_count <= wr_count + 9'd1;
          if (wr_count == PASS_LAST) begin
            wr_state <= ST_DRAIN;
          end
        end
        ST_DRAIN: begin
          // Beam 1 leaves a cycle before its last store write lands, because the
          // first word read for the port is weight 0 of beam 0.
          if (!wr_beam && pass_pipe == 0) begin
            wr_beam  <= 1'b1;
            wr_count <= 9'd0;
            wr_state <= ST_PASS;
          end else if (wr_beam && pass_pipe[PASS_LAT-2:0] == 0) begin
            wr_beam  <= 1'b0;
            wr_count <= 9'd0;
            wr_state <= ST_WRITE;
          end
        end
        ST_WRITE, ST_META, ST_NEXT: begin
          if (port_left || (wr_state == ST_NEXT && !port_held)) begin
            wr_count <= 9'd0;
            wr_beam  <= !wr_beam;
            wr_state <= wr_beam ? ST_IDLE : ST_WRITE;
          end else if (wr_state == ST_WRITE && !beam_part) begin
            wr_state <= ST_NEXT;
          end else if (issue) begin
            wr_count <= wr_count + 9'd1;
            if (wr_state == ST_META) begin
              wr_state <= ST_NEXT;
            end else if (wr_count == LAST_INDEX) begin
              wr_state <= ST_META;
            end
          end
        end
        default: begin
          wr_state <= ST_IDLE;
        end
      endcase
    end
  end

  // STORE WRITES
  // W[i] goes into [31:0] of word i as it leaves the converters. The quiescent
  // word goes into [63:32] later in the pass, with the stored W[i] written back
  // beside it.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_t_we   <= 1'b0;
      wr_t_beam <= 1'b0;
      wr_t_idx  <= 6'd0;
      wr_t_data <= 64'd0;
    end else begin
      wr_t_we   <= pass_pipe[PASS_LAT-1] && (pass_convert || pass_quiescent) && !wr_flush;
      wr_t_beam <= wr_beam;
      wr_t_idx  <= pass_end[5:0];
      wr_t_data <= pass_quiescent ? {cfg_word_q, stored_w[FIX_LAT-1]} : {32'd0, fix_im, fix_re};
    end
  end

  // BANK WRITE PORT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_wb_we   <= 1'b0;
      sol_wb_beam <= 1'b0;
      sol_wb_meta <= 1'b0;
      sol_wb_addr <= 6'd0;
    end else if (wr_flush) begin
      sol_wb_we <= 1'b0;
    end else if (issue) begin
      sol_wb_we   <= 1'b1;
      sol_wb_beam <= wr_beam;
      sol_wb_meta <= wr_state == ST_META;
      sol_wb_addr <= (wr_state == ST_META) ? 6'd0 : wr_count[5:0];
    end else if (!port_held) begin
      sol_wb_we <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      sol_wb_wdata <= (wr_state == ST_META) ? {20'd0, beam_shift, scale_e} : stored_word;
      sol_wb_ttd   <= cfg_ttd[64*wr_beam+:64];
    end
  end

  // The done pulse follows the cycle in which the bank takes the scale write.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sol_wb_done <= 2'b00;
    end else begin
      sol_wb_done <= {2{!wr_flush && port_taken && sol_wb_meta}} & (2'b01 << sol_wb_beam);
    end
  end

  // PHASE REPORT
  // Both flags follow the state one cycle late, which matches the port.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_done_q    <= 1'b1;
      wr_writing_q <= 1'b0;
    end else begin
      wr_done_q <= wr_flush || ((wr_state == ST_IDLE) && !wr_start);
      wr_writing_q <= !wr_flush &&
          ((wr_state == ST_WRITE) || (wr_state == ST_META) || (wr_state == ST_NEXT));
    end
  end

  assign wr_done = wr_done_q;
  assign wr_writing = wr_writing_q;

endmodule
