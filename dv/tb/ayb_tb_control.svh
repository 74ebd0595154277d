// LANE ERRORS AND ENGINE CONTROL WRITES DURING ADAPTIVE WINDOWS

localparam int CONTROL_GAP_PERMILLE = 100;
localparam int CONTROL_MISMATCH_PERMILLE = 50;
localparam int CONTROL_SWAP_OFFSET = 24000;  // 12,000 valid beats after the window end
localparam int CONTROL_INTERVAL_FIRST = 300;
localparam int CONTROL_INTERVAL_LONG = 400;
localparam int CONTROL_INTERVAL_SHORT = 280;

// write taken in cycle taken, with a partial beat on the lanes in that cycle
task automatic control_write_partial(longint taken, logic [15:0] addr, logic [31:0] data);
  int gaps = gap_permille;
  int mismatches = mismatch_permille;
  meet_before(taken);
  gap_permille = 0;
  mismatch_permille = 1000;
  fork
    wr(addr, data);
    begin
      @(posedge clk);
      #1;
      gap_permille = gaps;
      mismatch_permille = mismatches;
    end
  join
  if (apb_done_cycle != taken + 1)
    fail($sformatf(
         "write 0x%04h meant for cycle %0d completed in cycle %0d", addr, taken, apb_done_cycle));
endtask

// one partial beat on the lanes in cycle at, with no other gap around it
task automatic control_partial(longint at);
  meet_before(at);
  mismatch_permille = 1000;
  @(posedge clk);
  #1 mismatch_permille = 0;
endtask

// LANE_MISMATCH read in the cycle before it reads set and in that cycle, then
// cleared in the cycle before and in that cycle
task automatic control_mismatch_rounds();
  longint at;
  gap_permille = 0;
  mismatch_permille = 0;
  for (int offset = 1; offset <= 2; offset++) begin
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_LANE_MISMATCH);
    at = cycle + 20;
    fork
      control_partial(at);
      gap_read(at + offset, AYB_REG_INT_STATUS);
    join
  end
  for (int offset = 1; offset <= 2; offset++) begin
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_LANE_MISMATCH);
    at = cycle + 20;
    fork
      control_partial(at);
      meet_write(at + offset, AYB_REG_INT_STATUS, 32'h1 << AYB_INT_LANE_MISMATCH);
    join
    rd_only(AYB_REG_INT_STATUS);
  end
endtask

// ELEM_SAT and INT_STATUS read in the cycles before and in which they read set
// Element 0's calibration goes from 0 to a full-scale gain in cycle at, so its
// ingest saturates from that beat on if the plant data reach full scale.
task automatic control_sat_rounds(logic [31:0] gain);
  longint at;
  for (int e = 0; e < AYB_NUM_ELEM; e++) wr(elem_addr(e, AYB_ELEM_CAL), 32'h0);
  for (int round = 0; round < 4; round++) begin
    tick(20);
    wr(AYB_REG_ELEM_SAT, 32'hFFFF);
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_ELEM_SAT);
    at = cycle + 20;
    meet_write(at, elem_addr(0, AYB_ELEM_CAL), gain);
    gap_read(at + 4 + round % 2, round < 2 ? AYB_REG_INT_STATUS : AYB_REG_ELEM_SAT);
    wr(elem_addr(0, AYB_ELEM_CAL), 32'h0);
  end
endtask

// BEAMb_OVERFLOW read in the cycle of the first saturating output beat and in
// the cycle after it
// The beam is manual, and its shadow holds full-scale weights with no shift.
// Each round swaps to that bank at an even index and back 64 beats later.
task automatic control_overflow_rounds(int beam);
  longint at;
  longint unsigned index;
  for (int i = 0; i < AYB_NUM_DOF; i++)
    wr(beam_addr(beam, AYB_BEAM_SHADOW_W + 16'(4 * i)), 32'h0000_7FFF);
  wr(beam_addr(beam, AYB_BEAM_SHADOW_SCALE), 32'h0);
  wr(beam_addr(beam, AYB_BEAM_SHADOW_TTD_LO), 32'h0);
  wr(beam_addr(beam, AYB_BEAM_SHADOW_TTD_HI), 32'h0);
  meet_ref_last_beat();
  for (int round = 0; round < 2; round++) begin
    wr(AYB_REG_INT_STATUS, 32'h1 << (AYB_INT_BEAM0_OVERFLOW + beam));
    at = cycle + 40;
    index = meet_index_at(at);
    wr(beam_addr(beam, AYB_BEAM_ARM_HI), 32'(index >> 32));
    wr(beam_addr(beam, AYB_BEAM_ARM_LO), index[31:0]);
    gap_read(at + AYB_LATENCY + round, AYB_REG_INT_STATUS);
    index = meet_index_at(at + AYB_SNAP_PERIOD);
    wr(beam_addr(beam, AYB_BEAM_ARM_HI), 32'(index >> 32));
    wr(beam_addr(beam, AYB_BEAM_ARM_LO), index[31:0]);
    tick(AYB_SNAP_PERIOD + AYB_LATENCY + 20);
  end
endtask

// ADAPTIVE WINDOWS WITH GAPS AND PARTIAL BEATS
// Gaps and partial beats run through every window, read-out and solve. A
// partial beat carries random payload and must count nowhere. SINGLE is taken
// in a cycle with a partial beat and RUN in a gap cycle, so each window starts
// at the next valid beat. The first swap offset is 12,000 valid beats, which
// come about 14,000 cycles after the window end, so the swap is on time only if
// the offset is counted in valid samples. Lone partial beats close the test.
task automatic test_adapt_gap_mismatch();
  max_cycles = 150000;
  adapt_setup("adapt_i2", "main", 2'b11, CONTROL_SWAP_OFFSET, AYB_WIN_INTERVAL_MIN);
  gap_permille = CONTROL_GAP_PERMILLE;
  mismatch_permille = CONTROL_MISMATCH_PERMILLE;
  measure($sformatf("gaps %0d and partial beats %0d per mille", gap_permille, mismatch_permille));

  // single window started at a partial beat
  control_write_partial(cycle + 20, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  adapt_wait_solve();
  adapt_collect(2'b11);

  // two windows of RUN, started in a gap cycle
  wr(AYB_REG_SWAP_OFFSET, AYB_SWAP_OFFSET_MAX);
  meet_write(cycle + 20, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_RUN_BIT, 1'b1);
  for (int n = 0; n < 2; n++) begin
    adapt_wait_solve();
    adapt_collect(2'b11);
  end
  adapt_stop();
  rd_only(AYB_REG_INT_STATUS);
  control_mismatch_rounds();
  tick(100);
endtask

// ENGINE CONTROL WRITES WHILE THE ENGINE RUNS
// With RUN high, writes of RUN = 1 and of RUN with SINGLE change nothing.
// WIN_INTERVAL is raised in the middle of the first interval and lowered early
// in the second, and each next start is still counted from the previous start
// beat. After RUN is cleared, a SINGLE window runs, and writes of RUN = 0 during
// its window and its solve have no effect.
task automatic test_adapt_meet_control();
  longint start_beat;
  max_cycles = 140000;
  adapt_setup("adapt_i1", "main", 2'b11, 0, CONTROL_INTERVAL_FIRST);
  meet_engine_start(1'b1);

  // RUN again and SINGLE with RUN high in the first window
  tick(2000);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_RUN_BIT);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_RUN_BIT | 32'h1 << AYB_ENG_SINGLE_BIT);
  rd_only(AYB_REG_ENGINE_CTRL);

  // longer interval before the next start
  tick(3000);
  wr(AYB_REG_WIN_INTERVAL, CONTROL_INTERVAL_LONG);
  measure($sformatf(
          "WIN_INTERVAL %0d taken %0d cycles after the start beat",
          CONTROL_INTERVAL_LONG,
          apb_done_cycle - 1 - meet_start
          ));
  adapt_wait_solve();
  adapt_collect(2'b11);

  // shorter interval early in the second one
  start_beat = meet_start + longint'(AYB_SNAP_PERIOD * CONTROL_INTERVAL_LONG);
  if (cycle < start_beat + 1000 ||
      cycle > start_beat + longint'(AYB_SNAP_PERIOD * CONTROL_INTERVAL_SHORT) - 1000)
    fail($sformatf("interval write in cycle %0d, start beat %0d", cycle, start_beat));
  wr(AYB_REG_WIN_INTERVAL, CONTROL_INTERVAL_SHORT);
  measure($sformatf(
          "WIN_INTERVAL %0d taken %0d cycles after the second start beat",
          CONTROL_INTERVAL_SHORT,
          apb_done_cycle - 1 - start_beat
          ));
  for (int n = 0; n < 2; n++) begin
    adapt_wait_solve();
    adapt_collect(2'b11);
  end
  adapt_stop();
  adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE", 200);

  // RUN = 0 written while RUN is low, in a single window and in its solve
  meet_engine_start(1'b0);
  tick(5000);
  wr(AYB_REG_ENGINE_CTRL, 32'h0);
  adapt_wait_window_end();
  tick(3000);
  wr(AYB_REG_ENGINE_CTRL, 32'h0);
  rd_only(AYB_REG_ENGINE_STATUS);
  adapt_wait_solve();
  adapt_collect(2'b11);
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

// NORMALIZATION FAULT OF ONE BEAM
// Beam 0 commits SH = 63, so SH - E is over 47 for every exponent below 16 and
// its normalization falls back to the quiescent set, while beam 1 solves the
// same window. Only beam 0's CFG_SCALE changes, and its Eq is kept. Beam 0 then
// turns manual and swaps to a saturating bank and back, twice.
task automatic test_adapt_range_fault();
  logic [31:0] scale;
  max_cycles = 60000;
  adapt_setup("adapt_i1", "main", 2'b11, AYB_SWAP_OFFSET_MAX);
  rd(beam_addr(0, AYB_BEAM_CFG_SCALE), scale);
  wr(beam_addr(0, AYB_BEAM_CFG_SCALE), {scale[31:14], 6'd63, scale[7:0]});
  adapt_commit(0);
  adapt_wait_commit(0);
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);

  adapt_start(1'b0);
  adapt_wait_solve();
  rd_only(AYB_REG_INT_STATUS);
  adapt_collect(2'b11);
  rd_only(AYB_REG_SOLVE_STATUS);

  // beam 0 manual with a saturating bank
  adapt_mode(0, 1'b0);
  control_overflow_rounds(0);
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

// RESTART AFTER AN ABORT THAT ENDS A READ-OUT
// Each abort is taken one cycle after a window-end beat in cycle c, so that
// window ends and its read-out and solve are dropped. The restart is taken in
// c + 4, the next cycle in which an access can be taken, and starts a window at
// once at the beat in that cycle, with no WINDOW_LATE. Without the abort a RUN
// write there would wait for the beat in c + 403. ENGINE_STATUS must then show
// WINDOW alone, also in c + 200, where the dropped read-out would have run. A
// SINGLE window is stopped by ABORT and restarted by RUN, and that window is
// stopped by clearing RUN and restarted by SINGLE, whose solve then runs.
localparam int CONTROL_READOUT_PROBE = 200;

// ENGINE_STATUS read now, within the window that starts at the beat in start_beat
task automatic control_engine_status(longint start_beat);
  logic [31:0] data;
  longint taken;
  rd(AYB_REG_ENGINE_STATUS, data);
  taken = apb_done_cycle - 1;
  if (taken < start_beat + 2)
    fail($sformatf("ENGINE_STATUS read in cycle %0d, before WINDOW can read set", taken));
  else if (data != 32'h1 << AYB_ENG_ST_WINDOW_BIT)
    fail($sformatf(
         "ENGINE_STATUS read in cycle %0d, start beat in cycle %0d: 0x%08h, expected WINDOW alone",
         taken,
         start_beat,
         data
         ));
endtask

task automatic control_window_late(string when);
  logic [31:0] data;
  rd(AYB_REG_INT_STATUS, data);
  if (data[AYB_INT_WINDOW_LATE]) fail($sformatf("WINDOW_LATE set %s", when));
endtask

// abort one cycle after the end of the window that started at meet_start, then
// the restart in the next free access cycle
task automatic control_restart(logic [31:0] abort_data, logic [31:0] restart_data);
  longint end_cycle = meet_end_cycle(0, 0);
  meet_write(end_cycle + 1, AYB_REG_ENGINE_CTRL, abort_data);
  wr(AYB_REG_ENGINE_CTRL, restart_data);
  meet_start = apb_done_cycle - 1;
  if (meet_start != end_cycle + 4)
    fail($sformatf("restart meant for cycle %0d taken in cycle %0d", end_cycle + 4, meet_start));
  measure($sformatf(
          "ENGINE_CTRL 0x%0h taken 1 cycle and 0x%0h %0d cycles after the window-end beat",
          abort_data,
          restart_data,
          meet_start - end_cycle
          ));
  control_engine_status(meet_start);
  rd_only(AYB_REG_WIN_END_LO);
  rd_only(AYB_REG_WIN_END_HI);
  control_window_late($sformatf("after the restart in cycle %0d", meet_start));
  meet_before(end_cycle + CONTROL_READOUT_PROBE);
  control_engine_status(meet_start);
endtask

task automatic test_adapt_abort_restart();
  max_cycles = 80000;
  adapt_setup("adapt_i1", "main", 2'b11, 0);
  meet_engine_start(1'b0);
  control_restart(32'h1 << AYB_ENG_ABORT_BIT, 32'h1 << AYB_ENG_RUN_BIT);
  control_restart(32'h0, 32'h1 << AYB_ENG_SINGLE_BIT);

  // the solve of the window started by SINGLE
  adapt_wait_window_end();
  rd_only(AYB_REG_WIN_END_LO);
  rd_only(AYB_REG_WIN_END_HI);
  adapt_wait_solve();
  adapt_collect(2'b11);
  control_window_late("after the solve of the last window");
  tick(100);
endtask

task automatic run_control_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_gap_mismatch": test_adapt_gap_mismatch();
    "adapt_meet_control": test_adapt_meet_control();
    "adapt_range_fault": test_adapt_range_fault();
    "adapt_abort_restart": test_adapt_abort_restart();
    default: known = 1'b0;
  endcase
endtask
