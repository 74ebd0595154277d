module ayb_cov_tb;

  localparam int MAX_CYCLES = 600_000;
  localparam int PIPE = 5;  // s1 to s6
  localparam logic [47:0] COUNT_START = 48'hFFFF_FFFF_0000 - 48'd40000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int   cyc = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // DUT
  logic          ing_beat_valid_s1;
  logic [  47:0] wb_count;
  logic          pst_valid_s6;
  logic [2047:0] pst_cov_win_s6;
  logic          reg_run;
  logic          reg_single;
  logic          reg_abort;
  logic [   9:0] reg_win_interval;
  logic          sol_cov_rd_en;
  logic [   5:0] sol_cov_rd_row;
  logic          sol_cov_release;
  logic          cov_rd_valid;
  logic [3167:0] cov_rd_data;
  logic          cov_win_start;
  logic          cov_win_end_s2;
  logic [  47:0] cov_win_end_index;
  logic          cov_win_ready;
  logic          cov_window_active;
  logic          cov_readout_active;
  logic          cov_win_late_evt;

  ayb_cov u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .ing_beat_valid_s1 (ing_beat_valid_s1),
      .wb_count          (wb_count),
      .pst_valid_s6      (pst_valid_s6),
      .pst_cov_win_s6    (pst_cov_win_s6),
      .reg_run           (reg_run),
      .reg_single        (reg_single),
      .reg_abort         (reg_abort),
      .reg_win_interval  (reg_win_interval),
      .sol_cov_rd_en     (sol_cov_rd_en),
      .sol_cov_rd_row    (sol_cov_rd_row),
      .sol_cov_release   (sol_cov_release),
      .cov_rd_valid      (cov_rd_valid),
      .cov_rd_data       (cov_rd_data),
      .cov_win_start     (cov_win_start),
      .cov_win_end_s2    (cov_win_end_s2),
      .cov_win_end_index (cov_win_end_index),
      .cov_win_ready     (cov_win_ready),
      .cov_window_active (cov_window_active),
      .cov_readout_active(cov_readout_active),
      .cov_win_late_evt  (cov_win_late_evt)
  );

  // LOG
  int log_fd;

  // SNAPSHOT DATA
  // Every beat gets its own vector from a hash of its number, which the
  // reference script recomputes. Full-scale beats alternate between the two
  // corners that give the largest products of either sign.
  function automatic logic [31:0] mix32(input logic [31:0] a, input logic [31:0] b);
    logic [31:0] x;
    x = (a * 32'h9E37_79B1) ^ ((b + 32'h7F4A_7C15) * 32'h85EB_CA77);
    x = x ^ (x >> 16);
    x = x * 32'h7FEB_352D;
    x = x ^ (x >> 15);
    x = x * 32'h846C_A68B;
    x = x ^ (x >> 16);
    return x;
  endfunction

  function automatic logic [2047:0] beat_vector(input int beat, input bit full_scale);
    logic [2047:0] v;
    logic [  31:0] r;
    logic [  31:0] sel;
    logic [  15:0] re;
    logic [  15:0] im;
    for (int i = 0; i < 64; i++) begin
      if (full_scale) begin
        re = (i % 2 == 0) ? 16'h8000 : 16'h7FFF;
        im = 16'h8000;
      end else begin
        r   = mix32(beat, i);
        sel = mix32(beat, i + 64);
        re  = r[15:0];
        im  = r[31:16];
        if (sel[3:0] == 4'd0) re = sel[4] ? 16'h8000 : 16'h7FFF;
        if (sel[7:5] == 3'd0) im = sel[8] ? 16'h8000 : 16'h7FFF;
      end
      v[32*i+:32] = {im, re};
    end
    return v;
  endfunction

  // BEAT STREAM
  bit stream_on = 1'b0;
  bit full_scale = 1'b0;
  int gap_left = 0;
  int beat_number = 0;
  logic [47:0] count = COUNT_START;
  int preset_at_beat = -1;
  logic [47:0] preset_value;
  bit pipe_valid[PIPE];
  int pipe_beat[PIPE];
  bit pipe_full[PIPE];

  bit beat_after_reset = 1'b0;

  always @(negedge clk) begin
    bit valid;
    valid = 1'b0;

    // The ingest and pre-steering pipelines are in reset too, so they are
    // emptied and the counter restarts from 0.
    if (!rst_n) begin
      for (int k = 0; k < PIPE; k++) pipe_valid[k] = 1'b0;
      count = '0;
      gap_left = 0;
      beat_after_reset = 1'b1;
    end else if (beat_after_reset) begin
      valid = stream_on;
      beat_after_reset = 1'b0;
    end else if (stream_on) begin
      if (gap_left > 0) begin
        gap_left--;
      end else if ($urandom_range(0, 999) < 3) begin
        gap_left = $urandom_range(10, 120);
      end else begin
        valid = $urandom_range(0, 7) != 0;
      end
    end

    if (valid && beat_number == preset_at_beat) begin
      count = preset_value;
      $fwrite(log_fd, "PRESET %0d %0d\n", cyc, count);
    end

    // s6 carries the beat that was in s1 five cycles ago
    pst_valid_s6 <= pipe_valid[PIPE-1];
    if (pipe_valid[PIPE-1]) begin
      pst_cov_win_s6 <= beat_vector(pipe_beat[PIPE-1], pipe_full[PIPE-1]);
    end else begin
      pst_cov_win_s6 <= {64{$urandom()}};
    end
    for (int k = PIPE - 1; k > 0; k--) begin
      pipe_valid[k] = pipe_valid[k-1];
      pipe_beat[k]  = pipe_beat[k-1];
      pipe_full[k]  = pipe_full[k-1];
    end
    pipe_valid[0] = valid;
    pipe_beat[0]  = beat_number;
    pipe_full[0]  = full_scale;

    ing_beat_valid_s1 <= valid;
    wb_count <= count;
    if (valid) begin
      $fwrite(log_fd, "V %0d %0d %0d %0d\n", cyc, beat_number, count, full_scale);
      beat_number++;
      count = count + 48'd2;
    end
  end

  // SOLVER
  typedef enum int {
    SOL_IDLE,
    SOL_READ,
    SOL_WAIT
  } sol_state_t;

  sol_state_t sol_state = SOL_IDLE;
  int release_delay = 20;
  int sol_wait = 0;
  int sol_next = 0;
  int sol_got = 0;
  int sol_order[64];
  int req_row[$];
  int req_cycle[$];
  int req_readout[$];
  int readouts = 0;  // ready rises seen
  int releases = 0;
  bit ready_q = 1'b0;

  always @(negedge clk) begin
    if (!rst_n) begin
      sol_cov_rd_en   <= 1'b0;
      sol_cov_rd_row  <= '0;
      sol_cov_release <= 1'b0;
      sol_state = SOL_IDLE;
      ready_q   = 1'b0;
      req_row.delete();
      req_cycle.delete();
      req_readout.delete();
    end else begin
      sol_cov_rd_en   <= 1'b0;
      sol_cov_release <= 1'b0;

      if (cov_rd_valid) begin
        if (req_row.size() == 0) begin
          $fwrite(log_fd, "ERROR %0d read data without a request\n", cyc);
        end else begin
          $fwrite(log_fd, "RD %0d %0d %0d %0d %h\n", cyc, req_readout[0], req_row[0],
                  cyc - req_cycle[0], cov_rd_data);
          void'(req_row.pop_front());
          void'(req_cycle.pop_front());
          void'(req_readout.pop_front());
          sol_got++;
        end
      end

      // An abort drops the hand-over, and the solver then gives up the read-out.
      case (sol_state)
        SOL_IDLE: begin
          if (cov_win_ready && !ready_q) begin
            for (int k = 0; k < 64; k++) sol_order[k] = k;
            sol_order.shuffle();
            sol_next  = 0;
            sol_got   = 0;
            sol_state = SOL_READ;
          end
        end
        SOL_READ: begin
          if (!cov_win_ready) begin
            sol_state = SOL_IDLE;
          end else if (sol_next < 64) begin
            if ($urandom_range(0, 2) != 0) begin
              sol_cov_rd_en  <= 1'b1;
              sol_cov_rd_row <= sol_order[sol_next][5:0];
              req_row.push_back(sol_order[sol_next]);
              req_cycle.push_back(cyc);
              req_readout.push_back(readouts - 1);
              sol_next++;
            end
          end else if (sol_got == 64) begin
            sol_wait  = release_delay;
            sol_state = SOL_WAIT;
          end
        end
        default: begin
          if (!cov_win_ready) begin
            sol_state = SOL_IDLE;
          end else if (sol_wait > 0) begin
            sol_wait--;
          end else begin
            sol_cov_release <= 1'b1;
            $fwrite(log_fd, "RELEASE %0d %0d\n", cyc, readouts - 1);
            releases++;
            sol_state = SOL_IDLE;
          end
        end
      endcase

      if (cov_win_ready && !ready_q) readouts++;
      ready_q = cov_win_ready;
    end
  end

  // DUT EVENTS
  bit window_active_q = 1'b0;
  bit ready_seen_q = 1'b0;
  int last_write_back = -1;

  always @(negedge clk) begin
    if (rst_n) begin
      if (cov_win_start) $fwrite(log_fd, "START %0d\n", cyc);
      if (cov_win_end_s2) $fwrite(log_fd, "END %0d %0d\n", cyc, cov_win_end_index);
      if (cov_win_late_evt) $fwrite(log_fd, "LATE %0d\n", cyc);
      if (cov_win_ready && !ready_seen_q) $fwrite(log_fd, "READY %0d %0d\n", cyc, last_write_back);
      if (cov_window_active != window_active_q) begin
        $fwrite(log_fd, "ACTIVE %0d %0d\n", cyc, cov_window_active);
      end
      if (cov_readout_active != cov_win_ready) begin
        $fwrite(log_fd, "ERROR %0d read-out status differs from ready\n", cyc);
      end
      if (u_dut.cov_ram_ce && u_dut.cov_ram_we) last_write_back = cyc;  // accumulator RAM write
    end else if ({cov_rd_valid, cov_win_start, cov_win_end_s2, cov_win_ready, cov_window_active,
                  cov_readout_active, cov_win_late_evt} != '0) begin
      $fwrite(log_fd, "ERROR %0d output active in reset\n", cyc);
    end
    window_active_q = rst_n && cov_window_active;
    ready_seen_q = rst_n && cov_win_ready;
  end

  // REGISTER DRIVERS
  task automatic set_run(input bit value);
    @(negedge clk);
    reg_run <= value;
    $fwrite(log_fd, "RUN %0d %0d\n", cyc, value);
    if (!value) begin
      reg_abort <= 1'b1;
      $fwrite(log_fd, "ABORT %0d\n", cyc);
      @(negedge clk);
      reg_abort <= 1'b0;
    end
  endtask

  task automatic pulse_single();
    @(negedge clk);
    reg_single <= 1'b1;
    $fwrite(log_fd, "SINGLE %0d\n", cyc);
    @(negedge clk);
    reg_single <= 1'b0;
  endtask

  task automatic pulse_abort();
    @(negedge clk);
    reg_abort <= 1'b1;
    $fwrite(log_fd, "ABORT %0d\n", cyc);
    @(negedge clk);
    reg_abort <= 1'b0;
  endtask

  task automatic set_interval(input int value);
    @(negedge clk);
    reg_win_interval <= value[9:0];
    $fwrite(log_fd, "INTERVAL %0d %0d\n", cyc, value);
  endtask

  // Reset is asserted and released just after a rising edge, so the log names
  // the first cycle in reset and the first cycle out of it. The register file
  // would reset RUN and the interval at the same time. A SINGLE write and a
  // valid beat land in the first cycle out of reset.
  task automatic pulse_reset(input int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    $fwrite(log_fd, "RESET %0d\n", cyc + 1);
    reg_run <= 1'b0;
    reg_single <= 1'b0;
    reg_abort <= 1'b0;
    reg_win_interval <= 10'd563;
    repeat (cycles) @(posedge clk);
    rst_n <= 1'b1;
    $fwrite(log_fd, "UNRESET %0d\n", cyc + 1);
    @(negedge clk);
    reg_single <= 1'b1;
    $fwrite(log_fd, "SINGLE %0d\n", cyc);
    @(negedge clk);
    reg_single <= 1'b0;
  endtask

  task automatic wait_ready();
    do @(negedge clk); while (!cov_win_ready);
  endtask

  task automatic wait_cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_start();
    do @(negedge clk); while (!cov_win_start);
  endtask

  task automatic wait_end();
    do @(negedge clk); while (!cov_win_end_s2);
  endtask

  task automatic wait_releases(input int n);
    while (releases < n) @(negedge clk);
  endtask

  // SCENARIO
  string log_name;

  initial begin
    if (!$value$plusargs("log=%s", log_name)) log_name = "cov_run.log";
    log_fd = $fopen(log_name, "w");
    if (log_fd == 0) $fatal(1, "cannot open %s", log_name);

    reg_run = 1'b0;
    reg_single = 1'b0;
    reg_abort = 1'b0;
    reg_win_interval = 10'd563;
    ing_beat_valid_s1 = 1'b0;
    wb_count = '0;
    pst_valid_s6 = 1'b0;
    pst_cov_win_s6 = '0;
    $fwrite(log_fd, "INTERVAL 0 563\n");

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    stream_on = 1'b1;
    wait_cycles(50);

    // Single window, with a counter preset in its middle.
    preset_at_beat = beat_number + 9000;
    preset_value   = 48'hFFFF_FFFF_FF00;
    pulse_single();
    wait_cycles(300);
    pulse_single();  // ignored, window in flight
    wait_releases(1);
    wait_cycles(200);

    // RUN at the shortest interval. The second run window is full scale and
    // the third is released late, which defers the fourth.
    set_interval(270);
    set_run(1'b1);
    wait_start();
    wait_cycles(100);
    pulse_single();  // ignored, RUN high
    wait_end();
    wait_start();
    full_scale = 1'b1;
    wait_end();
    full_scale = 1'b0;
    wait_releases(3);
    release_delay = 4000;
    wait_start();
    wait_end();
    wait_releases(4);
    release_delay = 20;

    // Abort in the middle of the late window, then a single window.
    wait_start();
    wait_cycles(7000);
    pulse_abort();
    wait_cycles(3000);
    set_run(1'b0);
    wait_cycles(100);
    pulse_single();

    // RUN set while the single window waits for its release starts late.
    wait_end();
    release_delay = 1500;
    wait_cycles(5);
    set_run(1'b1);
    wait_releases(5);
    release_delay = 20;
    wait_end();
    wait_releases(6);
    wait_cycles(50);
    set_run(1'b0);
    wait_cycles(100);

    // Abort during the read-out, with rows already read, then a clean window.
    pulse_single();
    wait_ready();
    wait_cycles(40);
    pulse_abort();
    wait_cycles(2);
    pulse_single();
    wait_releases(7);
    wait_cycles(30);

    // Abort early and late in the last pass. The next window starts at once,
    // so its first pair follows the aborted pass closely.
    pulse_single();
    wait_end();
    wait_cycles(6);
    pulse_abort();
    wait_cycles(2);
    pulse_single();
    wait_end();
    wait_cycles(110);
    pulse_abort();
    wait_cycles(2);
    pulse_single();
    wait_releases(8);
    wait_cycles(30);

    // Reset in the middle of a run window, then a single window requested in
    // the first cycle out of reset.
    set_interval(270);
    set_run(1'b1);
    wait_start();
    wait_cycles(9000);
    pulse_reset(3);
    wait_releases(9);
    wait_cycles(30);

    // Reset during the last pass, then during a read-out.
    pulse_single();
    wait_end();
    wait_cycles(60);
    pulse_reset(1);
    wait_end();
    wait_ready();
    wait_cycles(30);
    pulse_reset(2);
    wait_releases(10);
    wait_cycles(100);

    $fwrite(log_fd, "DONE %0d\n", cyc);
    $fclose(log_fd);
    $display("cov unit testbench finished at cycle %0d", cyc);
    $finish;
  end

  initial begin
    wait (cyc == MAX_CYCLES);
    $fatal(1, "time-out at cycle %0d", cyc);
  end

endmodule
