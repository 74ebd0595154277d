module tb_solver;

  localparam int COV_LAT = 3;  // read latency of the covariance source
  localparam int MAX_ROWS = 64 * 32;
  localparam int SOLVE_LIMIT = 40000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.389 clk = ~clk;

  // SETTINGS AND HOST PORT
  logic          reg_run = 1'b0;
  logic          reg_abort = 1'b0;
  logic [  31:0] reg_loading = '0;
  logic [   1:0] reg_beam_adaptive = '0;
  logic [   1:0] beam_left = '0;  // made manual during the solve
  logic          reg_sol_sel = 1'b0;
  logic          reg_sol_write = 1'b0;
  logic [  15:0] reg_sol_addr = '0;
  logic [  31:0] reg_sol_wdata = '0;
  logic [   3:0] reg_sol_strb = '0;
  wire           sol_reg_ready;
  wire           sol_reg_err;
  wire  [  31:0] sol_reg_rdata;

  // COVARIANCE SOURCE
  logic          cov_win_start = 1'b0;
  logic          cov_win_end_s2 = 1'b0;
  logic          cov_win_ready = 1'b0;
  logic          cov_window_active = 1'b0;
  logic          cov_rd_valid;
  logic [3167:0] cov_rd_data;
  wire           sol_cov_rd_en;
  wire  [   5:0] sol_cov_rd_row;
  wire           sol_cov_release;

  // WEIGHT BANK SINK
  logic [   1:0] wb_sol_hold = '0;
  wire           sol_wb_we;
  wire           sol_wb_beam;
  wire           sol_wb_meta;
  wire  [   5:0] sol_wb_addr;
  wire  [  31:0] sol_wb_wdata;
  wire  [  63:0] sol_wb_ttd;
  wire  [   1:0] sol_wb_done;
  wire           sol_busy;
  wire           sol_writing;
  wire  [  31:0] sol_status;
  wire  [  31:0] sol_cycles;
  wire  [   1:0] sol_ttd_equal;
  wire  [   1:0] sol_commit_busy;
  wire           sol_done_evt;
  wire           sol_fault_evt;
  wire  [   1:0] sol_beam_fault_evt;
  wire  [   1:0] sol_commit_evt;
  wire           sol_abort_done_evt;

  ayb_solver dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .reg_run           (reg_run),
      .reg_abort         (reg_abort),
      .reg_loading       (reg_loading),
      .reg_beam_adaptive (reg_beam_adaptive & ~beam_left),
      .reg_sol_sel       (reg_sol_sel),
      .reg_sol_write     (reg_sol_write),
      .reg_sol_addr      (reg_sol_addr),
      .reg_sol_wdata     (reg_sol_wdata),
      .reg_sol_strb      (reg_sol_strb),
      .sol_reg_ready     (sol_reg_ready),
      .sol_reg_err       (sol_reg_err),
      .sol_reg_rdata     (sol_reg_rdata),
      .cov_win_start     (cov_win_start),
      .cov_win_end_s2    (cov_win_end_s2),
      .cov_win_ready     (cov_win_ready),
      .cov_window_active (cov_window_active),
      .cov_rd_valid      (cov_rd_valid),
      .cov_rd_data       (cov_rd_data),
      .sol_cov_rd_en     (sol_cov_rd_en),
      .sol_cov_rd_row    (sol_cov_rd_row),
      .sol_cov_release   (sol_cov_release),
      .wb_sol_hold       (wb_sol_hold),
      .sol_wb_we         (sol_wb_we),
      .sol_wb_beam       (sol_wb_beam),
      .sol_wb_meta       (sol_wb_meta),
      .sol_wb_addr       (sol_wb_addr),
      .sol_wb_wdata      (sol_wb_wdata),
      .sol_wb_ttd        (sol_wb_ttd),
      .sol_wb_done       (sol_wb_done),
      .sol_busy          (sol_busy),
      .sol_writing       (sol_writing),
      .sol_status        (sol_status),
      .sol_cycles        (sol_cycles),
      .sol_ttd_equal     (sol_ttd_equal),
      .sol_commit_busy   (sol_commit_busy),
      .sol_done_evt      (sol_done_evt),
      .sol_fault_evt     (sol_fault_evt),
      .sol_beam_fault_evt(sol_beam_fault_evt),
      .sol_commit_evt    (sol_commit_evt),
      .sol_abort_done_evt(sol_abort_done_evt)
  );

  // COVARIANCE ROWS
  logic [3167:0] cov_mem[MAX_ROWS];
  int cov_base = 0;
  logic [COV_LAT-1:0] cov_valid_pipe = '0;
  logic [5:0] cov_row_pipe[COV_LAT];

  always @(posedge clk) begin
    cov_valid_pipe  <= {cov_valid_pipe[COV_LAT-2:0], sol_cov_rd_en};
    cov_row_pipe[0] <= sol_cov_rd_row;
    for (int k = 1; k < COV_LAT; k++) cov_row_pipe[k] <= cov_row_pipe[k-1];
    // Flops with an asynchronous reset keep their power-up value until the first
    // edge in reset, so the check starts with the reset released.
    if (rst_n && sol_cov_rd_en && !cov_win_ready) begin
      $display("ERROR: covariance read while the window is not ready at %0t", $time);
      errors++;
    end
  end

  assign cov_rd_valid = cov_valid_pipe[COV_LAT-1];
  assign cov_rd_data  = cov_rd_valid ? cov_mem[cov_base+cov_row_pipe[COV_LAT-1]] : '0;

  // BANK SINK
  // A write is taken in a cycle in which it is on the port with its beam
  // adaptive and the hold of its beam low, as in the weight bank, and the abort
  // cycle drops it. The sink
  // checks that every beam is written in order, weight 0 to 63 and then the
  // scale, and that the done pulse follows the cycle of the scale write.
  localparam int MAX_HOLDS = 1024;

  logic [31:0] bank_w[2][64];
  logic [31:0] bank_scale[2];
  logic [63:0] bank_ttd[2];
  int bank_writes[2];
  int done_count[2];
  int held_count = 0;  // cycles with a write on the port and its beam held
  int errors = 0;
  logic [1:0] meta_taken = '0;

  int hold_count = 0;
  int hold_beam[MAX_HOLDS];
  int hold_start[MAX_HOLDS];
  int hold_end[MAX_HOLDS];

  wire [1:0] bank_open = reg_beam_adaptive & ~beam_left;
  wire port_taken = rst_n && sol_wb_we && !wb_sol_hold[sol_wb_beam] && !reg_abort &&
      bank_open[sol_wb_beam];

  always @(posedge clk) begin
    meta_taken <= '0;
    if (port_taken) begin
      if (sol_wb_meta) begin
        if (bank_writes[sol_wb_beam] != 64) begin
          $display("ERROR: scale of beam %0d written after %0d words at %0t", sol_wb_beam,
                   bank_writes[sol_wb_beam], $time);
          errors++;
        end
        bank_scale[sol_wb_beam] <= sol_wb_wdata;
        bank_ttd[sol_wb_beam]   <= sol_wb_ttd;
        meta_taken[sol_wb_beam] <= 1'b1;
      end else begin
        if (int'(sol_wb_addr) != bank_writes[sol_wb_beam]) begin
          $display("ERROR: weight %0d of beam %0d written as word %0d at %0t", sol_wb_addr,
                   sol_wb_beam, bank_writes[sol_wb_beam], $time);
          errors++;
        end
        bank_w[sol_wb_beam][sol_wb_addr] <= sol_wb_wdata;
      end
      bank_writes[sol_wb_beam] <= bank_writes[sol_wb_beam] + 1;
    end
    if (rst_n && sol_wb_we && wb_sol_hold[sol_wb_beam]) held_count <= held_count + 1;
    if (rst_n && sol_wb_done != meta_taken) begin
      $display("ERROR: done pulses %b after scale writes %b at %0t", sol_wb_done, meta_taken,
               $time);
      errors++;
    end
    for (int b = 0; b < 2; b++) begin
      if (sol_wb_done[b]) done_count[b] <= done_count[b] + 1;
    end
  end

  // HOLD STIMULUS
  // The hold of a beam is high in the cycles of its windows, counted like
  // SOLVE_CYCLES from the window-end beat.
  int since_end = -1;
  int since_next;

  always @(posedge clk) begin
    since_next = cov_win_end_s2 ? 3 : (since_end >= 0 ? since_end + 1 : -1);
    since_end <= since_next;
    for (int b = 0; b < 2; b++) begin
      logic held;
      held = 1'b0;
      for (int k = 0; k < hold_count; k++) begin
        if (hold_beam[k] == b && since_next >= hold_start[k] && since_next < hold_end[k])
          held = 1'b1;
      end
      wb_sol_hold[b] <= held;
    end
  end

  // LEAVE STIMULUS
  // A beam made manual in cycle leave_at after the window end, counted like the
  // holds, reads ADAPTIVE low from the next cycle until the next window starts.
  int   leave_beam = -1;
  int   leave_at = -1;
  logic leave_armed = 1'b0;

  always @(posedge clk) begin
    if (cov_win_start) begin
      beam_left   <= '0;
      leave_armed <= 1'b0;
    end else begin
      if (cov_win_end_s2) leave_armed <= 1'b1;
      if (leave_armed && leave_beam >= 0 && since_end == leave_at) beam_left[leave_beam] <= 1'b1;
    end
  end

  // PHASE TIMES
  // Clock of every phase change after the window end, for the schedule table.
  logic [3:0] last_phase = '0;

  always @(posedge clk) begin
    last_phase <= dut.u_ctrl.ctl_state;
    if (dut.u_ctrl.ctl_state != last_phase && since_end >= 0 && out_fd != 0)
      $fdisplay(out_fd, "phase %0d %0d", dut.u_ctrl.ctl_state, since_end);
  end

  // HOST WRITES
  task automatic host_write(input logic [15:0] addr, input logic [31:0] data);
    int waited = 0;
    @(negedge clk);
    reg_sol_sel   = 1'b1;
    reg_sol_write = 1'b1;
    reg_sol_addr  = addr;
    reg_sol_wdata = data;
    reg_sol_strb  = 4'hf;
    @(posedge clk);
    while (!sol_reg_ready) begin
      @(posedge clk);
      waited++;
      if (waited > 2000) begin
        $display("ERROR: host write to %h never completed", addr);
        errors++;
        break;
      end
    end
    if (sol_reg_err) begin
      $display("ERROR: host write to %h refused", addr);
      errors++;
    end
    @(negedge clk);
    reg_sol_sel   = 1'b0;
    reg_sol_write = 1'b0;
  endtask

  task automatic wait_cycles(input int count);
    repeat (count) @(posedge clk);
  endtask

  // ONE WINDOW AND SOLVE
  // Returns after the solve has finished (or the abort has been taken).
  int out_fd;

  task automatic run_window(input int case_index, input int abort_at, input bit by_reset);
    int waited;
    int start_cycle;
    bit done_seen;
    cov_base   = 64 * case_index;
    held_count = 0;
    for (int b = 0; b < 2; b++) begin
      bank_writes[b] = 0;
      done_count[b]  = 0;
      for (int i = 0; i < 64; i++) bank_w[b][i] = 32'hdead_beef;
    end
    @(negedge clk);
    cov_win_start = 1'b1;
    cov_window_active = 1'b1;
    @(negedge clk);
    cov_win_start = 1'b0;
    wait_cycles(2000);
    @(negedge clk);
    cov_win_end_s2 = 1'b1;
    cov_window_active = 1'b0;
    @(negedge clk);
    cov_win_end_s2 = 1'b0;
    wait_cycles(126);
    @(negedge clk);
    cov_win_ready = 1'b1;
    waited = 0;
    done_seen = 1'b0;
    while (waited < SOLVE_LIMIT) begin
      @(posedge clk);
      waited++;
      if (sol_cov_release) cov_win_ready <= 1'b0;
      if (abort_at > 0 && waited == abort_at) begin
        if (by_reset) begin
          rst_n <= 1'b0;
          cov_win_ready <= 1'b0;
          repeat (3) @(posedge clk);
          rst_n <= 1'b1;
          repeat (300) @(posedge clk);
          if (sol_busy || sol_status != 0 || sol_cycles != 0) begin
            $display("ERROR: solver state survived the reset");
            errors++;
          end
          break;
        end
        reg_abort <= 1'b1;
        @(posedge clk);
        reg_abort <= 1'b0;
        cov_win_ready <= 1'b0;
        break;
      end
      if (sol_done_evt) begin
        done_seen = 1'b1;
        break;
      end
    end
    if (abort_at > 0 && by_reset) begin
      for (int k = 0; k < 200; k++) begin
        @(posedge clk);
        if (sol_wb_we || sol_busy || sol_cov_rd_en) begin
          $display("ERROR: solver active after reset");
          errors++;
          break;
        end
      end
      $fdisplay(out_fd, "abort %0d", case_index);
      return;
    end
    if (abort_at > 0) begin
      waited = 0;
      while (!sol_abort_done_evt && waited < 20) begin
        @(posedge clk);
        waited++;
      end
      if (waited >= 20) begin
        $display("ERROR: no abort done");
        errors++;
      end
      // writes must stop at once
      for (int k = 0; k < 200; k++) begin
        @(posedge clk);
        if (sol_wb_we || sol_busy) begin
          $display("ERROR: solver active after abort");
          errors++;
          break;
        end
      end
      $fdisplay(out_fd, "abort %0d", case_index);
      return;
    end
    if (!done_seen) begin
      $display("ERROR: solve of case %0d did not finish", case_index);
      errors++;
    end
    wait_cycles(4);
    $fdisplay(out_fd, "solve %0d %08h %0d %0d %0d %0d %0d %08h %08h %016h %016h %0d", case_index,
              sol_status, sol_cycles, bank_writes[0], bank_writes[1], done_count[0], done_count[1],
              bank_scale[0], bank_scale[1], bank_ttd[0], bank_ttd[1], held_count);
    for (int b = 0; b < 2; b++) begin
      for (int i = 0; i < 64; i++) $fdisplay(out_fd, "w %0d %0d %08h", b, i, bank_w[b][i]);
    end
  endtask

  // SCRIPT
  initial begin
    string script_name;
    string out_name;
    string cov_name;
    string word;
    int fd;
    int code;
    int arg0;
    int arg1;
    if (!$value$plusargs("script=%s", script_name)) $fatal(1, "no +script");
    if (!$value$plusargs("cov=%s", cov_name)) $fatal(1, "no +cov");
    if (!$value$plusargs("out=%s", out_name)) $fatal(1, "no +out");
    $readmemh(cov_name, cov_mem);
    fd = $fopen(script_name, "r");
    out_fd = $fopen(out_name, "w");
    if (fd == 0 || out_fd == 0) $fatal(1, "cannot open files");
    wait_cycles(3);
    @(negedge clk);
    rst_n = 1'b1;
    wait_cycles(300);
    while (!$feof(
        fd
    )) begin
      code = $fscanf(fd, "%s", word);
      if (code != 1) break;
      case (word)
        "write": begin
          code = $fscanf(fd, "%h %h", arg0, arg1);
          host_write(arg0[15:0], arg1);
        end
        "adaptive": begin
          code = $fscanf(fd, "%d", arg0);
          reg_beam_adaptive = arg0[1:0];
        end
        "loading": begin
          code = $fscanf(fd, "%h", arg0);
          reg_loading = arg0;
        end
        "hold": begin
          code = $fscanf(fd, "%d", arg0);
          if (arg0 > MAX_HOLDS) $fatal(1, "%0d hold windows, at most %0d", arg0, MAX_HOLDS);
          for (int k = 0; k < arg0; k++) begin
            code = $fscanf(fd, "%d %d %d", hold_beam[k], hold_start[k], hold_end[k]);
          end
          hold_count = arg0;
        end
        "leave": begin
          code = $fscanf(fd, "%d %d", leave_beam, leave_at);
        end
        "wait": begin
          code = $fscanf(fd, "%d", arg0);
          wait_cycles(arg0);
        end
        "solve": begin
          code = $fscanf(fd, "%d", arg0);
          run_window(arg0, 0, 1'b0);
        end
        "abort": begin
          code = $fscanf(fd, "%d %d", arg0, arg1);
          run_window(arg0, arg1, 1'b0);
        end
        "reset": begin
          code = $fscanf(fd, "%d %d", arg0, arg1);
          run_window(arg0, arg1, 1'b1);
        end
        default: begin
          $display("ERROR: unknown script word %s", word);
          errors++;
        end
      endcase
    end
    $fdisplay(out_fd, "errors %0d", errors);
    $fclose(out_fd);
    $finish;
  end

endmodule
