module ayb_solver_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        reg_abort,
    input logic        cov_win_ready,
    input logic        sol_cov_rd_en,
    input logic        sol_cov_release,
    input logic [ 1:0] wb_sol_hold,
    input logic        sol_wb_we,
    input logic        sol_wb_beam,
    input logic        sol_wb_meta,
    input logic [ 5:0] sol_wb_addr,
    input logic [31:0] sol_wb_wdata,
    input logic [63:0] sol_wb_ttd,
    input logic [ 1:0] sol_wb_done,
    input logic [ 1:0] ctl_part,
    input logic        ctl_write_start,
    input logic        wr_writing,
    input logic        sol_busy
);

  // BANK PORT
  // The bank takes a write in a cycle in which it is on the port with its beam
  // still taking part and the hold of that beam low. A held write stays on the
  // port unchanged, and nothing else moves onto it. The previous cycle is kept
  // in flops.
  wire          chk_part = ctl_part[sol_wb_beam];
  wire          chk_held = sol_wb_we && chk_part && wb_sol_hold[sol_wb_beam];
  wire          chk_taken = sol_wb_we && chk_part && !wb_sol_hold[sol_wb_beam] && !reg_abort;
  wire  [103:0] chk_port = {sol_wb_beam, sol_wb_meta, sol_wb_addr, sol_wb_wdata, sol_wb_ttd};

  logic         chk_held_q;
  logic         chk_left_q;
  logic         chk_scale_q;
  logic         chk_beam_q;
  logic [103:0] chk_port_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_held_q  <= 1'b0;
      chk_left_q  <= 1'b0;
      chk_scale_q <= 1'b0;
      chk_beam_q  <= 1'b0;
      chk_port_q  <= '0;
    end else begin
      chk_held_q  <= chk_held && !reg_abort;
      chk_left_q  <= sol_wb_we && !chk_part;
      chk_scale_q <= chk_taken && sol_wb_meta;
      chk_beam_q  <= sol_wb_beam;
      chk_port_q  <= chk_port;
    end
  end

  a_held_write_stays :
  assert property (@(posedge clk) disable iff (!rst_n) chk_held_q |-> sol_wb_we);

  a_held_port_stable :
  assert property (@(posedge clk) disable iff (!rst_n) chk_held_q |-> chk_port == chk_port_q);

  // A write still on the port after its beam left is dropped, and the beam
  // writes no more.
  a_no_write_after_leave :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_left_q |-> !(sol_wb_we && sol_wb_beam == chk_beam_q));

  a_done_one_beam :
  assert property (@(posedge clk) disable iff (!rst_n) sol_wb_done != 2'b11);

  a_done_after_scale :
  assert property (@(posedge clk) disable iff (!rst_n)
      sol_wb_done != 2'b00 |-> chk_scale_q && sol_wb_done == 2'b01 << chk_beam_q);

  a_scale_gives_done :
  assert property (@(posedge clk) disable iff (!rst_n) chk_scale_q |-> sol_wb_done != 2'b00);

  // WRITE SEQUENCE
  // Each beam taking part takes weight 0 to 63 in order and then its scale, so
  // at the end of the write phase it has taken 65 writes, or none if it did not
  // take part. A beam that leaves stops early, and an abort ends the count.
  logic [6:0] chk_taken_count[2];
  logic [1:0] chk_part_start;
  logic       chk_writing_q;
  logic       chk_abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_taken_count[0] <= '0;
      chk_taken_count[1] <= '0;
      chk_part_start <= '0;
      chk_writing_q <= 1'b0;
      chk_abort_q <= 1'b0;
    end else begin
      chk_writing_q <= wr_writing;
      chk_abort_q   <= reg_abort;
      if (reg_abort || ctl_write_start) begin
        chk_taken_count[0] <= '0;
        chk_taken_count[1] <= '0;
        chk_part_start <= ctl_part;
      end else if (chk_taken) begin
        chk_taken_count[sol_wb_beam] <= chk_taken_count[sol_wb_beam] + 7'd1;
      end
    end
  end

  wire [6:0] chk_count = chk_taken_count[sol_wb_beam];
  wire chk_phase_end = chk_writing_q && !wr_writing && !chk_abort_q;

  a_weight_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_taken && !sol_wb_meta |-> chk_count < 7'd64 && sol_wb_addr == chk_count[5:0]);

  a_scale_after_weights :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_taken && sol_wb_meta |-> chk_count == 7'd64 && sol_wb_addr == 6'd0);

  a_beam0_writes_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_phase_end |-> (chk_part_start[0] ? (!ctl_part[0] || chk_taken_count[0] == 7'd65) :
      chk_taken_count[0] == 7'd0));

  a_beam1_writes_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      chk_phase_end |-> (chk_part_start[1] ? (!ctl_part[1] || chk_taken_count[1] == 7'd65) :
      chk_taken_count[1] == 7'd0));

  // READ-OUT HAND-OVER
  a_read_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sol_cov_rd_en |-> cov_win_ready);

  a_release_while_ready :
  assert property (@(posedge clk) disable iff (!rst_n) sol_cov_release |-> cov_win_ready);

  a_no_read_after_release :
  assert property (@(posedge clk) disable iff (!rst_n) sol_cov_release |=> !sol_cov_rd_en);

  // ABORT
  a_abort_stops_writes :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort |=> !sol_wb_we);

  a_abort_clears_busy :
  assert property (@(posedge clk) disable iff (!rst_n) reg_abort |=> !sol_busy);

endmodule

module ayb_solver_sched_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       ctl_sweep_start,
    input logic [6:0] ctl_piv,
    input logic       ctl_tzg_start,
    input logic       ctl_back_start,
    input logic [7:0] seq_done,
    input logic       back_done
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PIPE = AYB_FP_CMSUB_LAT + 1;

  // LANE COMMANDS
  // These are the assumptions of the schedule proof (formal/ayb_solver_sched_props.sv)
  // about the solver control. A command waits until every sequencer and the back
  // substitution have been idle, with no other command, for a whole lane
  // pipeline, so no result is in flight.
  wire  [2:0] command = {ctl_sweep_start, ctl_tzg_start, ctl_back_start};
  logic [4:0] quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet <= '0;
    end else if (!(&seq_done && back_done) || |command) begin
      quiet <= '0;
    end else if (quiet != '1) begin
      quiet <= quiet + 5'd1;
    end
  end

  a_one_command :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(command));

  a_command_when_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) |command |-> int'(quiet) >= PIPE);

  a_pivot_moves_with_sweep :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(ctl_piv) |-> ctl_sweep_start);

  a_pivot_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) ctl_piv <= 7'd64);

endmodule

module ayb_solver_lane_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        lane_flush,
    input logic        op_valid,
    input logic [12:0] op_tag,
    input logic        res_valid,
    input logic [12:0] res_tag,
    input logic [ 1:0] lane_bank_re,
    input logic [ 1:0] lane_bank_we_res,
    input logic [ 1:0] lane_bank_we_load,
    input logic [ 7:0] op_ram_addr,
    input logic [ 7:0] lane_done_addr,
    input logic        op_rhs_rd,
    input logic [ 5:0] op_rhs_addr,
    input logic        rhs_we_res,
    input logic        load_rhs_we
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PIPE = AYB_FP_CMSUB_LAT + 1;

  // REGISTER-FILE USE
  // One write per bank and cycle, and no read of the word written in that cycle,
  // because the macro would return the old word.
  a_bank_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) (lane_bank_we_res & lane_bank_we_load) == 2'b00);

  a_rhs_one_writer :
  assert property (@(posedge clk) disable iff (!rst_n) !(rhs_we_res && load_rhs_we));

  a_bank_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      |(lane_bank_re & lane_bank_we_res) |-> (op_ram_addr != lane_done_addr));

  a_rhs_no_read_of_written_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      (op_rhs_rd && rhs_we_res) |-> (op_rhs_addr != lane_done_addr[5:0]));

  // RESULT TIMING
  // Every issued operation returns with its tag exactly PIPE cycles later unless
  // a flush comes in between. The schedule proof takes this as its lane model.
  logic [PIPE-1:0] issue_line;
  logic [    12:0] tag_line   [PIPE];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_line <= '0;
    end else if (lane_flush) begin
      issue_line <= '0;
    end else begin
      issue_line <= {issue_line[PIPE-2:0], op_valid};
    end
  end

  always_ff @(posedge clk) begin
    tag_line[0] <= op_tag;
    for (int stage = 1; stage < PIPE; stage++) begin
      tag_line[stage] <= tag_line[stage-1];
    end
  end

  a_result_after_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid == issue_line[PIPE-1]);

  a_result_tag_after_pipe :
  assert property (@(posedge clk) disable iff (!rst_n) res_valid |-> res_tag == tag_line[PIPE-1]);

endmodule

module ayb_solver_seq_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        seq_flush,
    input logic [ 6:0] seq_piv,
    input logic        op_valid,
    input logic        op_x_rhs,
    input logic        op_y_ram,
    input logic [27:0] op_sel
);

  /* verilator lint_off UNUSEDPARAM */
  `include "ayb_fp.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int PIPE = AYB_FP_CMSUB_LAT + 1;  // lane pipeline, issue to result
  localparam logic [2:0] X_A_NXT = 3'd1;
  localparam logic [2:0] Y_A_CUR_NEG = 3'd0;

  // PIVOT-COLUMN READS
  // Entry 0 of either pivot column reads as zero, so no issued operation may
  // take it. The column buffers see the live pivot index, which is seq_piv.
  wire [5:0] x_offset = op_sel[6:1] - seq_piv[5:0];
  wire [5:0] y_offset = op_sel[15:10] - seq_piv[5:0] + 6'd1;
  wire       a_nxt_read = op_valid && !op_x_rhs && op_sel[9:7] == X_A_NXT;
  wire       a_cur_read = op_valid && !op_y_ram && op_sel[18:16] == Y_A_CUR_NEG;

  a_a_nxt_read_not_pivot :
  assert property (@(posedge clk) disable iff (!rst_n) a_nxt_read |-> x_offset != 6'd0);

  a_a_cur_read_not_pivot :
  assert property (@(posedge clk) disable iff (!rst_n) a_cur_read |-> y_offset != 6'd0);

  // PIVOT HOLD
  // The column buffers place a result by its offset from the pivot index when
  // it lands, PIPE cycles after its operands were read with the same index.
  // Mirror the lane's valid pipe, which a flush clears.
  logic [PIPE-1:0] in_flight;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_flight <= '0;
    end else if (seq_flush) begin
      in_flight <= '0;
    end else begin
      in_flight <= {in_flight[PIPE-2:0], op_valid};
    end
  end

  wire busy = op_valid || |in_flight;

  a_pivot_holds_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) busy |-> $stable(seq_piv));

endmodule

module ayb_solver_colbuf_chk (
    input logic         clk,
    input logic         rst_n,
    input logic [223:0] lane_sel,
    input logic [  7:0] res_valid,
    input logic [103:0] res_tag,
    input logic [  5:0] buf_piv,
    input logic [  7:0] load_a_we,
    input logic [ 47:0] load_a_idx,
    input logic         back_t_we,
    input logic [  5:0] back_t_idx
);

  localparam int LANES = 8;
  localparam int SEL_W = 28;
  localparam int TAG_W = 13;
  localparam logic [3:0] K_MAT = 4'd1;
  localparam logic [3:0] K_DIAG = 4'd2;
  localparam logic [3:0] K_RHS = 4'd3;
  localparam logic [3:0] K_GRAM = 4'd4;
  localparam logic [3:0] K_SCN = 4'd5;
  localparam logic [3:0] K_SCZ = 4'd6;
  localparam logic [3:0] K_TACC = 4'd7;
  localparam logic [2:0] X_Z_NXT = 3'd2;
  localparam logic [1:0] ACC_D = 2'd1;
  localparam logic [1:0] ACC_G = 2'd2;
  localparam logic [1:0] ACC_T = 2'd3;

  // Lane that keeps the pairs at distance d or 64 - d, from the distance plan of
  // the weight solver schedule.
  function automatic int owner(input logic [5:0] offset);
    int distance;
    owner = -1;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int slot = 0; slot < 4; slot++) begin
        distance = (slot == 0) ? lane + 1 : (slot == 1) ? 16 - lane :
                   (slot == 2) ? 17 + lane : 32 - lane;
        if (int'(offset) == distance || (distance != 32 && int'(offset) == 64 - distance)) begin
          owner = lane;
        end
      end
    end
  endfunction

  logic [LANES-1:0] pivot_row_write;
  logic [LANES-1:0] pivot_diag_write;
  logic             t_two_writers;
  logic             t_two_beams;

  always_comb begin
    logic [5:0] rows       [LANES+1];
    logic       live       [LANES+1];
    logic       read_beam0;
    logic       read_beam1;
    for (int lane = 0; lane < LANES; lane++) begin
      pivot_row_write[lane] = res_valid[lane] && res_tag[TAG_W*lane+:4] == K_RHS &&
          res_tag[TAG_W*lane+10];
      pivot_diag_write[lane] = res_valid[lane] && res_tag[TAG_W*lane+:4] == K_DIAG &&
          res_tag[TAG_W*lane+10];
      live[lane] = res_valid[lane] && res_tag[TAG_W*lane+:4] == K_TACC;
      rows[lane] = res_tag[TAG_W*lane+4+:6];
    end
    live[LANES]   = back_t_we;
    rows[LANES]   = back_t_idx;
    t_two_writers = 1'b0;
    for (int first = 0; first <= LANES; first++) begin
      for (int second = first + 1; second <= LANES; second++) begin
        if (live[first] && live[second] && rows[first] == rows[second]) begin
          t_two_writers = 1'b1;
        end
      end
    end
    read_beam0 = 1'b0;
    read_beam1 = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_sel[SEL_W*lane+26+:2] == ACC_T) begin
        if (lane_sel[SEL_W*lane+25]) read_beam1 = 1'b1;
        else read_beam0 = 1'b1;
      end
    end
    t_two_beams = read_beam0 && read_beam1;
  end

  // RESULT PLACEMENT
  // Every result must land in the bank of the lane that produced it. A pivot
  // column entry is placed by its offset from the pivot, the other own-row
  // kinds by their index.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    wire [3:0] kind = res_tag[TAG_W*lane+:4];
    wire [5:0] index = res_tag[TAG_W*lane+4+:6];
    wire [5:0] offset = index - buf_piv;
    wire [SEL_W-1:0] sel = lane_sel[SEL_W*lane+:SEL_W];
    int result_owner;
    int load_owner;

    always_comb begin
      result_owner = owner(offset);
      load_owner   = owner(load_a_idx[6*lane+:6]);
    end

    a_column_result_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        (res_valid[lane] && kind == K_MAT && res_tag[TAG_W*lane+10]) |-> result_owner == lane);

    a_column_load_owned :
    assert property (@(posedge clk) disable iff (!rst_n) load_a_we[lane] |-> load_owner == lane);

    a_row_result_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        (res_valid[lane] && (kind == K_DIAG || kind == K_SCN)) |-> index[2:0] == lane);

    a_gram_result_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        (res_valid[lane] && kind == K_GRAM) |-> (index[2:0] == lane && index < 20));

    a_scaled_z_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        (res_valid[lane] && kind == K_SCZ) |-> index == lane);

    // own-row reads
    a_diag_read_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel[27:26] == ACC_D |-> sel[21:19] == lane);

    a_gram_read_owned :
    assert property (@(posedge clk) disable iff (!rst_n)
        sel[27:26] == ACC_G |-> (sel[21:19] == lane && sel[24:19] < 20));

    a_z_read_owned :
    assert property (@(posedge clk) disable iff (!rst_n) sel[9:7] == X_Z_NXT |-> sel[3:1] == lane);
  end

  // SHARED PATHS
  a_pivot_row_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pivot_row_write));

  a_pivot_diag_one_lane :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(pivot_diag_write));

  a_t_one_writer_per_row :
  assert property (@(posedge clk) disable iff (!rst_n) !t_two_writers);

  a_t_read_one_beam :
  assert property (@(posedge clk) disable iff (!rst_n) !t_two_beams);

endmodule

bind ayb_solver ayb_solver_chk u_solver_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .reg_abort      (reg_abort),
    .cov_win_ready  (cov_win_ready),
    .sol_cov_rd_en  (sol_cov_rd_en),
    .sol_cov_release(sol_cov_release),
    .wb_sol_hold    (wb_sol_hold),
    .sol_wb_we      (sol_wb_we),
    .sol_wb_beam    (sol_wb_beam),
    .sol_wb_meta    (sol_wb_meta),
    .sol_wb_addr    (sol_wb_addr),
    .sol_wb_wdata   (sol_wb_wdata),
    .sol_wb_ttd     (sol_wb_ttd),
    .sol_wb_done    (sol_wb_done),
    .ctl_part       (ctl_part),
    .ctl_write_start(ctl_write_start),
    .wr_writing     (wr_writing),
    .sol_busy       (sol_busy)
);

bind ayb_solver_lane ayb_solver_lane_chk u_lane_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .lane_flush       (lane_flush),
    .op_valid         (op_valid),
    .op_tag           (op_tag),
    .res_valid        (res_valid),
    .res_tag          (res_tag),
    .lane_bank_re     (lane_bank_re),
    .lane_bank_we_res (lane_bank_we_res),
    .lane_bank_we_load(lane_bank_we_load),
    .op_ram_addr      (op_ram_addr),
    .lane_done_addr   (lane_done_addr),
    .op_rhs_rd        (op_rhs_rd),
    .op_rhs_addr      (op_rhs_addr),
    .rhs_we_res       (rhs_we_res),
    .load_rhs_we      (load_rhs_we)
);

bind ayb_solver_colbuf ayb_solver_colbuf_chk u_colbuf_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_sel  (lane_sel),
    .res_valid (res_valid),
    .res_tag   (res_tag),
    .buf_piv   (buf_piv),
    .load_a_we (load_a_we),
    .load_a_idx(load_a_idx),
    .back_t_we (back_t_we),
    .back_t_idx(back_t_idx)
);

bind ayb_solver_seq ayb_solver_seq_chk u_seq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .seq_flush(seq_flush),
    .seq_piv  (seq_piv),
    .op_valid (op_valid),
    .op_x_rhs (op_x_rhs),
    .op_y_ram (op_y_ram),
    .op_sel   (op_sel)
);

bind ayb_solver ayb_solver_sched_chk u_sched_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ctl_sweep_start(ctl_sweep_start),
    .ctl_piv        (ctl_piv),
    .ctl_tzg_start  (ctl_tzg_start),
    .ctl_back_start (ctl_back_start),
    .seq_done       (seq_done),
    .back_done      (back_done)
);
