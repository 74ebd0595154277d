// ADAPTIVE TESTS
// Stimulus and beam configurations come from the scenario generator. Every
// expected value comes from the adaptive checker, which reads the port log.

localparam int ADAPT_POLL_GAP = 32;  // clocks between status polls
localparam int ADAPT_SOLVE_WAIT = 80000;  // clocks allowed for a window and its solve
localparam int ADAPT_LIMIT = 14400;
localparam int ADAPT_LAST_WRITE[2] = '{13677, 13743};  // window end to each beam's last write

int adapt_loading = 0;
string adapt_dir;
string adapt_case = "";
longint unsigned adapt_start_index = 0;  // counter index of the last window start

// STIMULUS
task automatic adapt_load(string name);
  int fd;
  int count;
  string path;
  if (!$value$plusargs("ADAPT_DIR=%s", adapt_dir))
    adapt_dir = $sformatf("build/tb/adaptive/seed%0d", seed);
  adapt_case = name;
  path = {adapt_dir, "/", name, ".info"};
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s (run the scenario generator first)", path));
    finish_run();
  end
  count = $fscanf(fd, "%d %d", adapt_beats, adapt_loading);
  $fclose(fd);
  if (count != 2 || adapt_beats <= 0 || adapt_beats > ADAPT_MAX_BEATS) begin
    fail($sformatf("%s: bad length or loading", path));
    finish_run();
  end
  path = {adapt_dir, "/", name, ".stim"};
  fd   = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    finish_run();
  end
  $fclose(fd);
  $readmemh(path, adapt_stim, 0, adapt_beats - 1);
  source_kind = SRC_FILE;
  gap_permille = 0;
  mismatch_permille = 0;
  measure($sformatf(
          "adaptive scenario %s, %0d beats, LOADING 0x%08h", name, adapt_beats, adapt_loading));
endtask

// CONFIGURATION
task automatic adapt_config(string variant, int beam);
  int fd;
  int count;
  int lines = 0;
  logic [15:0] addr;
  logic [31:0] data;
  bit err;
  string path = $sformatf("%s/%s_%s_b%0d.cfg", adapt_dir, adapt_case, variant, beam);
  fd = $fopen(path, "r");
  if (fd == 0) begin
    fail($sformatf("cannot open %s", path));
    finish_run();
  end
  forever begin
    count = $fscanf(fd, "%h %h", addr, data);
    if (count != 2) break;
    wr_status(addr, data, err);
    if (err) fail($sformatf("configuration write 0x%04h = 0x%08h refused", addr, data));
    lines++;
  end
  $fclose(fd);
  if (lines == 0) fail($sformatf("%s holds no writes", path));
endtask

task automatic adapt_commit(int beam, bit expect_refusal = 1'b0);
  bit err;
  wr_status(beam_addr(beam, AYB_BEAM_CFG_COMMIT), 32'h1, err);
  if (err != expect_refusal)
    fail($sformatf("commit of beam %0d: pslverr %0d, expected %0d", beam, err, expect_refusal));
endtask

task automatic adapt_wait_commit(int beam, int limit = ADAPT_SOLVE_WAIT);
  logic [31:0] data;
  longint start = cycle;
  forever begin
    rd(beam_addr(beam, AYB_BEAM_STATUS), data);
    if (!data[AYB_BEAM_ST_COMMIT_BIT]) break;
    if (cycle - start > longint'(limit)) begin
      fail($sformatf("COMMIT_BUSY of beam %0d still set after %0d clocks", beam, limit));
      break;
    end
    tick(ADAPT_POLL_GAP);
  end
endtask

task automatic adapt_mode(int beam, bit adaptive, bit enable = 1'b1);
  wr(beam_addr(beam, AYB_BEAM_CTRL), {30'h0, adaptive, enable});
endtask

// Scenario, both beams configured with one variant, engine settings, stream on
task automatic adapt_setup(string name, string variant, logic [1:0] adaptive, int swap_offset,
                           int interval = AYB_WIN_INTERVAL_RST);
  adapt_load(name);
  wr(AYB_REG_LOADING, 32'(adapt_loading));
  wr(AYB_REG_SWAP_OFFSET, 32'(swap_offset));
  wr(AYB_REG_WIN_INTERVAL, 32'(interval));
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_config(variant, b);
    adapt_commit(b);
    adapt_wait_commit(b);
  end
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, adaptive[b]);
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  stream_on = 1'b1;
  tick(32);
endtask

// ENGINE
// The window starts at the beat on the ports in the cycle the write is taken,
// one cycle before it completes.
task automatic adapt_start(bit run);
  wr(AYB_REG_ENGINE_CTRL, run ? 32'h1 : 32'h2);
  adapt_start_index = (last_index - 2 * longint'(last_beat_cycle - (apb_done_cycle - 1))) &
      64'hFFFF_FFFF_FFFF;
  measure(
      $sformatf(
      "window start requested in cycle %0d, start index %0d", apb_done_cycle - 1, adapt_start_index
      ));
endtask

function automatic longint unsigned adapt_end_index(int window, int interval);
  return (adapt_start_index + 64'(2 * AYB_SNAP_PERIOD) *
          (64'(window) * 64'(interval) + 64'(AYB_WIN_SNAPS - 1))) & 64'hFFFF_FFFF_FFFF;
endfunction

task automatic adapt_stop();
  wr(AYB_REG_ENGINE_CTRL, 32'h0);
endtask

// Wait for a sticky status bit, then clear it
task automatic adapt_wait_int(int bit_index, string what, int limit = ADAPT_SOLVE_WAIT);
  logic [31:0] data;
  longint start = cycle;
  forever begin
    rd(AYB_REG_INT_STATUS, data);
    if (data[bit_index]) break;
    if (cycle - start > longint'(limit)) begin
      fail($sformatf("%s not seen within %0d clocks", what, limit));
      return;
    end
    tick(ADAPT_POLL_GAP);
  end
  wr(AYB_REG_INT_STATUS, 32'h1 << bit_index);
endtask

task automatic adapt_wait_solve();
  adapt_wait_int(AYB_INT_SOLVE_DONE, "SOLVE_DONE");
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  rd_only(AYB_REG_WIN_END_LO);
  rd_only(AYB_REG_WIN_END_HI);
endtask

task automatic adapt_read_bank(int beam, bit live);
  logic [15:0] weights = live ? AYB_BEAM_LIVE_W : AYB_BEAM_SHADOW_W;
  for (int i = 0; i < AYB_NUM_DOF; i++) rd_only(beam_addr(beam, weights + 16'(4 * i)));
  rd_only(beam_addr(beam, live ? AYB_BEAM_LIVE_SCALE : AYB_BEAM_SHADOW_SCALE));
  rd_only(beam_addr(beam, live ? AYB_BEAM_LIVE_TTD_LO : AYB_BEAM_SHADOW_TTD_LO));
  rd_only(beam_addr(beam, live ? AYB_BEAM_LIVE_TTD_HI : AYB_BEAM_SHADOW_TTD_HI));
  rd_only(beam_addr(beam, AYB_BEAM_STATUS));
endtask

// After a solve: both swaps, then the live banks with some output in between
task automatic adapt_collect(logic [1:0] beams);
  for (int b = 0; b < AYB_NUM_BEAM; b++)
    if (beams[b]) adapt_wait_int(AYB_INT_BEAM0_SWAP + b, $sformatf("swap of beam %0d", b));
  tick(64);
  for (int b = 0; b < AYB_NUM_BEAM; b++) if (beams[b]) adapt_read_bank(b, 1'b1);
  rd_only(AYB_REG_INT_STATUS);
endtask

// Clears a stale WINDOW_END first, so it waits for a window still running
task automatic adapt_wait_window_end();
  wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_WINDOW_END);
  adapt_wait_int(AYB_INT_WINDOW_END, "WINDOW_END");
endtask

// SINR ON STEERED VECTORS WITH A COMMON TTD PER BEAM
task automatic test_adapt_sinr(string name, bit two_windows);
  max_cycles = 200000;
  adapt_setup(name, "main", 2'b11, AYB_SWAP_OFFSET_MAX, AYB_WIN_INTERVAL_MIN);
  adapt_start(two_windows);
  adapt_wait_solve();
  adapt_collect(2'b11);
  if (two_windows) begin
    adapt_wait_solve();
    adapt_collect(2'b11);
    adapt_stop();
  end
  tick(200);
endtask

// ADAPTATION TIME, K = 4 ON BOTH BEAMS
// With a zero offset every swap is late, so it shows the full solve time.
task automatic test_adapt_time();
  max_cycles = 120000;
  adapt_setup("adapt_i3", "main", 2'b11, 0);
  adapt_start(1'b1);
  for (int n = 0; n < 2; n++) begin
    adapt_wait_solve();
    adapt_collect(2'b11);
  end
  adapt_stop();
  tick(100);
endtask

// K = 1, 2, 3 AFTER K = 4, AND THE FIRST SOLVE AFTER RESET
// A commit made during solve n takes effect at the configuration point of
// solve n + 1, so each commit is issued one solve ahead. The swap offsets of
// the later solves put a target on a beam's last shadow write and one beat
// before it, so the swaps land on either side of the on-time limit.
task automatic test_adapt_kseq();
  string order[4] = '{"main", "k1", "k2", "k3"};
  int offsets[5] = '{
      0,
      2 * ADAPT_LAST_WRITE[0],
      2 * ADAPT_LAST_WRITE[0] - 1,
      2 * ADAPT_LAST_WRITE[1] + 1,
      2 * ADAPT_LAST_WRITE[1] - 2
  };
  max_cycles = 140000;
  adapt_setup("adapt_i3", "k1", 2'b11, 0, AYB_WIN_INTERVAL_MIN);
  adapt_start(1'b1);
  tick(200);
  for (int n = 0; n < 5; n++) begin
    if (n < 4) begin
      for (int b = 0; b < AYB_NUM_BEAM; b++) begin
        adapt_wait_commit(b);
        adapt_config(order[n], b);
        adapt_commit(b);
      end
    end
    adapt_wait_solve();
    if (n < 4) wr(AYB_REG_SWAP_OFFSET, 32'(offsets[n+1]));
    adapt_collect(2'b11);
  end
  adapt_stop();
  tick(100);
endtask

// QUIESCENT WRITES DURING A FALLBACK COPY
// Zero loading and a dead element fault the shared factorization. The host
// rewrites the pending quiescent set meanwhile, and the fallback must copy the
// committed one.
task automatic test_adapt_fallback_qw();
  logic [31:0] status;
  int rounds = 0;
  max_cycles = 90000;
  adapt_setup("adapt_dead", "main", 2'b11, AYB_SWAP_OFFSET_MAX);
  wr(AYB_REG_LOADING, 32'h0);
  adapt_start(1'b0);
  adapt_wait_window_end();

  // rewrite the pending quiescent sets until the solve and its copy are done
  do begin
    for (int b = 0; b < AYB_NUM_BEAM; b++)
    for (int i = 0; i < AYB_NUM_DOF; i++)
    wr(beam_addr(b, AYB_BEAM_CFG_QW + 16'(4 * i)), rng.bits32());
    rd(AYB_REG_INT_STATUS, status);
    rounds++;
  end while (!status[AYB_INT_SOLVE_DONE] && rounds < 100);
  measure($sformatf("%0d rounds of pending quiescent writes during the solve", rounds));
  adapt_wait_solve();
  adapt_collect(2'b11);
  for (int i = 0; i < AYB_NUM_DOF; i += 7) rd_only(beam_addr(1, AYB_BEAM_CFG_QW + 16'(4 * i)));
  tick(100);
endtask

// DEAD ELEMENT: ZERO LOADING FALLS BACK, NONZERO LOADING SOLVES
task automatic test_adapt_dead(string name = "adapt_dead");
  max_cycles = 150000;
  adapt_setup(name, "main", 2'b11, 0);
  wr(AYB_REG_LOADING, 32'h0);
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);
  wr(AYB_REG_LOADING, 32'(adapt_loading));
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);
  tick(100);
endtask

// FULL-SCALE INTERFERER
// A calibration gain of 1.25 also saturates the ingest.
task automatic test_adapt_full();
  max_cycles = 90000;
  for (int e = 0; e < AYB_NUM_ELEM; e++) wr(elem_addr(e, AYB_ELEM_CAL), 32'h0000_5000);
  adapt_setup("adapt_full", "main", 2'b11, AYB_SWAP_OFFSET_MAX);
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);
  rd_only(AYB_REG_ELEM_SAT);
  rd_only(AYB_REG_INT_STATUS);
  control_sat_rounds(32'h7FFF_7FFF);
  rd_only(AYB_REG_ELEM_SAT);
  tick(100);
endtask

// SWAP ON THE LAST SNAPSHOT OF A WINDOW
// Beam 1 stays manual and swaps at the window-end index, then at the odd index
// after the next window end. Beam 0 solves both windows.
task automatic test_adapt_swap_last();
  max_cycles = 120000;
  adapt_setup("adapt_i2", "main", 2'b01, 0);
  load_shadow(1, 14, 20, 1'b1);
  adapt_start(1'b0);
  arm(1, adapt_end_index(0, 0));
  adapt_wait_solve();
  adapt_collect(2'b01);
  load_shadow(1, 14, 21, 1'b1);
  adapt_start(1'b0);
  arm(1, adapt_end_index(0, 0) + 1);
  adapt_wait_solve();
  adapt_collect(2'b01);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  tick(100);
endtask

// RESET IN MID-SOLVE, THEN AN ACCESS IN THE FIRST CYCLE AFTER RESET
task automatic test_adapt_reset();
  logic [31:0] data;
  max_cycles = 120000;
  adapt_setup("adapt_i1", "main", 2'b11, 0);
  adapt_start(1'b0);
  adapt_wait_window_end();
  tick(3000);
  rd_only(AYB_REG_ENGINE_STATUS);
  apply_reset(5);
  @(posedge clk);
  rd(AYB_REG_ID, data);
  if (data != AYB_ID_VALUE) fail($sformatf("ID read in the first cycle after reset: %08h", data));
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  rd_only(AYB_REG_ENGINE_STATUS);
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_read_bank(b, 1'b1);
  tick(20000);
  rd_only(AYB_REG_INT_STATUS);

  // the first solve after reset
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_config("main", b);
    adapt_commit(b);
    adapt_wait_commit(b);
    adapt_mode(b, 1'b1);
  end
  wr(AYB_REG_LOADING, 32'(adapt_loading));
  wr(AYB_REG_SWAP_OFFSET, 32'h0);
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);
  tick(100);
endtask

// ABORT IN MID-SOLVE AND IN MID BANK WRITE
task automatic test_adapt_abort();
  logic [31:0] data;
  logic [31:0] solve_cycles;
  max_cycles = 200000;
  adapt_setup("adapt_i1", "main", 2'b11, 0);
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);
  rd(AYB_REG_SOLVE_CYCLES, solve_cycles);

  // mid-solve
  adapt_start(1'b0);
  adapt_wait_window_end();
  tick(int'(solve_cycles) / 2);
  wr(AYB_REG_ENGINE_CTRL, 32'h4);
  adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE after an abort in mid-solve", 200);
  tick(ADAPT_LIMIT + 2000);
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_read_bank(b, 1'b1);
  rd_only(AYB_REG_INT_STATUS);

  // mid bank write
  adapt_start(1'b0);
  adapt_wait_window_end();
  tick(int'(solve_cycles) - 400);
  do
    rd(AYB_REG_ENGINE_STATUS, data);
  while (!data[AYB_ENG_ST_WRITE_BIT] && data[AYB_ENG_ST_SOLVE_BIT]);
  if (!data[AYB_ENG_ST_WRITE_BIT]) fail("bank write of the solve not seen in ENGINE_STATUS");
  wr(AYB_REG_ENGINE_CTRL, 32'h4);
  adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE after an abort in the bank write", 200);
  tick(ADAPT_LIMIT);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_read_bank(b, 1'b1);
    adapt_read_bank(b, 1'b0);
  end

  // the next solve rewrites the partly written shadow
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);
  tick(100);
endtask

// ONE BEAM RECONFIGURED WHILE THE OTHER STREAMS
task automatic test_adapt_reconfig();
  max_cycles = 160000;
  adapt_setup("adapt_i3", "main", 2'b01, 0, AYB_WIN_INTERVAL_MIN);
  load_shadow(1, 14, 20, 1'b1);
  swap_soon(1);
  wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_BEAM1_SWAP);
  adapt_start(1'b1);

  // new constraints and TTD for beam 1, then adaptive
  adapt_config("moved", 1);
  adapt_commit(1);
  adapt_wait_commit(1);
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_mode(1, 1'b1);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  adapt_wait_solve();
  adapt_collect(2'b11);

  // beam 1 back to manual in mid-solve, disabled and enabled again
  adapt_wait_window_end();
  tick(2000);
  adapt_mode(1, 1'b0);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  load_shadow(1, 14, 19, 1'b0);
  adapt_mode(1, 1'b0, 1'b0);
  tick(300);
  adapt_mode(1, 1'b0, 1'b1);
  swap_soon(1);
  wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_BEAM1_SWAP);
  adapt_wait_solve();
  adapt_collect(2'b01);
  rd_only(AYB_REG_INT_STATUS);
  adapt_stop();
  tick(100);
endtask

// UNEQUAL TTD REFUSAL
task automatic test_adapt_ttd_refuse();
  max_cycles = 80000;
  adapt_setup("adapt_i1", "main", 2'b00, 0);
  wr(beam_addr(0, AYB_BEAM_CFG_TTD_LO), 32'h3333_3334);
  adapt_commit(0, 1'b1);
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  wr(beam_addr(1, AYB_BEAM_CFG_TTD_HI), 32'hB0BB_BBBB);
  adapt_commit(1, 1'b1);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));

  // the committed set is unchanged and may go adaptive
  adapt_mode(0, 1'b1);
  adapt_mode(1, 1'b1);
  rd_only(beam_addr(0, AYB_BEAM_CTRL));
  rd_only(beam_addr(1, AYB_BEAM_CTRL));
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);

  // equal values commit again
  wr(beam_addr(0, AYB_BEAM_CFG_TTD_LO), 32'h3333_3333);
  wr(beam_addr(0, AYB_BEAM_CFG_TTD_HI), 32'h3333_3333);
  adapt_commit(0);
  adapt_wait_commit(0);
  rd_only(beam_addr(0, AYB_BEAM_CFG_TTD_LO));
  tick(100);
endtask

// COMMIT DURING A WINDOW AT THE SHORTEST INTERVAL
// The first commit lands early in window 1, before its configuration point,
// the second late in window 2, after its point. No solve may mix two sets.
task automatic test_adapt_commit_window();
  max_cycles = 150000;
  adapt_setup("adapt_i3", "main", 2'b11, 0, AYB_WIN_INTERVAL_MIN);
  adapt_start(1'b1);
  wait_index(adapt_end_index(1, AYB_WIN_INTERVAL_MIN) - 64'(2 * AYB_SNAP_PERIOD * 250));
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_config("moved", b);
    adapt_commit(b);
  end
  adapt_wait_solve();
  adapt_collect(2'b11);
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_wait_commit(b);
  wait_index(adapt_end_index(2, AYB_WIN_INTERVAL_MIN) - 64'(2 * AYB_SNAP_PERIOD * 8));
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_config("k2", b);
    adapt_commit(b);
  end
  for (int n = 0; n < 3; n++) begin
    adapt_wait_solve();
    adapt_collect(2'b11);
  end
  adapt_stop();
  tick(100);
endtask

// WRITES AFTER A COMMIT REQUEST ARE REFUSED UNTIL IT TAKES EFFECT
task automatic test_adapt_commit_rules();
  logic [15:0] targets[7] = '{
      AYB_BEAM_CFG_K,
      AYB_BEAM_CFG_SCALE,
      AYB_BEAM_CFG_TTD_LO,
      AYB_BEAM_CFG_TTD_HI,
      AYB_BEAM_CFG_F + 16'h4,
      AYB_BEAM_CFG_QW + 16'h14,
      AYB_BEAM_CFG_C + 16'h11C
  };
  logic [31:0] data;
  bit err;
  max_cycles = 120000;
  adapt_setup("adapt_i3", "main", 2'b11, 0, AYB_WIN_INTERVAL_MIN);
  adapt_start(1'b1);
  tick(2000);
  adapt_config("k3", 0);
  adapt_commit(0);
  adapt_commit(0, 1'b1);
  rd(beam_addr(0, AYB_BEAM_STATUS), data);
  if (!data[AYB_BEAM_ST_COMMIT_BIT]) fail("COMMIT_BUSY clear while a commit waits");
  foreach (targets[n]) begin
    wr_status(beam_addr(0, targets[n]), 32'h0000_0001, err);
    if (!err) fail($sformatf("pending write 0x%03h accepted while COMMIT_BUSY", targets[n]));
    rd_only(beam_addr(0, targets[n]));
  end
  wr_status(beam_addr(1, AYB_BEAM_CFG_F), 32'h0000_1000, err);
  if (err) fail("pending write of the other beam refused");
  adapt_wait_solve();
  adapt_collect(2'b11);
  adapt_wait_commit(0);
  foreach (targets[n]) rd_only(beam_addr(0, targets[n]));
  wr_status(beam_addr(0, AYB_BEAM_CFG_F + 16'h4), 32'h0000_0000, err);
  if (err) fail("pending write refused after the commit took effect");
  adapt_wait_solve();
  adapt_collect(2'b11);
  adapt_stop();
  tick(100);
endtask

// A COUNTER PRESET DURING A SOLVE DOES NOT STRAND THE AUTOMATIC SWAP
// The preset moves the counter half the range away from the window-end index.
task automatic test_adapt_preset();
  longint unsigned preset;
  max_cycles = 90000;
  adapt_setup("adapt_i2", "main", 2'b11, AYB_SWAP_OFFSET_MAX);
  adapt_start(1'b0);
  adapt_wait_window_end();
  tick(1500);
  preset = (tb_count + 64'h8000_0000_3000) & 64'hFFFF_FFFF_FFFE;
  wr(AYB_REG_COUNTER_HI, 32'(preset >> 32));
  wr(AYB_REG_COUNTER_LO, 32'(preset));
  adapt_wait_solve();
  adapt_collect(2'b11);
  rd_only(AYB_REG_COUNTER_LO);
  rd_only(AYB_REG_COUNTER_HI);
  tick(100);
endtask

// SETTING ADAPTIVE CANCELS AN ARMED MANUAL SWAP
// Beam 1 has half of a new shadow written and an arm pending when it becomes
// adaptive. The half-written bank must never go live.
task automatic test_adapt_arm_cancel();
  max_cycles = 90000;
  adapt_setup("adapt_i2", "main", 2'b01, 0);
  adapt_start(1'b0);
  for (int i = 0; i < AYB_NUM_DOF / 2; i++)
    wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'(4 * i)), random_weight(14));
  arm(1, tb_count + 64'd6000);
  adapt_mode(1, 1'b1);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  rd_only(AYB_REG_INT_STATUS);
  adapt_wait_solve();
  adapt_collect(2'b11);
  tick(100);
endtask

// A PARTIAL UPDATE AFTER A COMMIT KEEPS THE OTHER FIELDS
task automatic test_adapt_partial_update();
  max_cycles = 90000;
  adapt_setup("adapt_i3", "main", 2'b11, 0);
  wr(beam_addr(0, AYB_BEAM_CFG_F), 32'h0000_1800);
  wr(beam_addr(1, AYB_BEAM_CFG_SCALE), {18'h0, 6'd16, 2'b00, 6'h3D});
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_commit(b);
    adapt_wait_commit(b);
    rd_only(beam_addr(b, AYB_BEAM_CFG_K));
    rd_only(beam_addr(b, AYB_BEAM_CFG_SCALE));
    rd_only(beam_addr(b, AYB_BEAM_CFG_TTD_LO));
    rd_only(beam_addr(b, AYB_BEAM_CFG_F));
    rd_only(beam_addr(b, AYB_BEAM_CFG_C + 16'h104));
  end
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);
  tick(100);
endtask

// GRAM PIVOT FAULT IN BEAM 1 ONLY, THEN SMALLER K ON BOTH BEAMS
// Beam 1's second constraint column is zero, so its own constraint solve fails
// while beam 0 solves the same window. The last window has beam 1 alone.
task automatic test_adapt_beam1_fault();
  max_cycles = 150000;
  adapt_setup("adapt_i2", "zero1", 2'b11, 0);
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);

  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_config("k1", b);
    adapt_commit(b);
    adapt_wait_commit(b);
  end
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b11);

  adapt_config("zero1", 1);
  adapt_commit(1);
  adapt_wait_commit(1);
  adapt_mode(0, 1'b0);
  adapt_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b10);
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

task automatic run_adaptive_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_sinr1": test_adapt_sinr("adapt_i1", 1'b0);
    "adapt_sinr2": test_adapt_sinr("adapt_i2", 1'b0);
    "adapt_sinr3": test_adapt_sinr("adapt_i3", 1'b1);
    "adapt_time": test_adapt_time();
    "adapt_kseq": test_adapt_kseq();
    "adapt_fallback_qw": test_adapt_fallback_qw();
    "adapt_dead": test_adapt_dead();
    "adapt_dead_first": test_adapt_dead("adapt_dead0");
    "adapt_dead_last": test_adapt_dead("adapt_dead15");
    "adapt_beam1_fault": test_adapt_beam1_fault();
    "adapt_full": test_adapt_full();
    "adapt_swap_last": test_adapt_swap_last();
    "adapt_reset": test_adapt_reset();
    "adapt_abort": test_adapt_abort();
    "adapt_reconfig": test_adapt_reconfig();
    "adapt_ttd_refuse": test_adapt_ttd_refuse();
    "adapt_commit_window": test_adapt_commit_window();
    "adapt_commit_rules": test_adapt_commit_rules();
    "adapt_preset": test_adapt_preset();
    "adapt_arm_cancel": test_adapt_arm_cancel();
    "adapt_partial_update": test_adapt_partial_update();
    default: known = 1'b0;
  endcase
endtask
