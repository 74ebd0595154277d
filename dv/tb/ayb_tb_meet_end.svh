// END OF A SOLVE OF BOTH BEAMS
// Both beams take part, so beam 0 makes its own last shadow write 66 cycles
// before the solve ends and beam 1 makes the last write of the solve. With a
// zero swap offset beam 0 swaps late on the beat in the cycle of its own last
// write and beam 1 on the beat in the cycle in which the solve ends. Windows
// are started with SINGLE, except in the test that sets RUN.

localparam int MEET_COPY_MIN = 257;  // commit copy with the engine idle
localparam int MEET_COPY_MAX = 260;

// BEAM_STATUS read taken in cycle taken, for the checker's COMMIT_BUSY rule
task automatic meet_status_read(longint taken, int beam);
  meet_before(taken);
  rd_only(beam_addr(beam, AYB_BEAM_STATUS));
  if (apb_done_cycle != taken + 1)
    fail($sformatf(
         "BEAM_STATUS read meant for cycle %0d completed in cycle %0d", taken, apb_done_cycle));
endtask

// poll until COMMIT_BUSY reads clear, and report when against a reference cycle
task automatic meet_commit_settle(int beam, longint reference);
  logic [31:0] data;
  longint busy_read = 0;
  forever begin
    rd(beam_addr(beam, AYB_BEAM_STATUS), data);
    if (!data[AYB_BEAM_ST_COMMIT_BIT] || cycle > reference + 2 * MEET_COPY_MAX) break;
    busy_read = apb_done_cycle - 1;
  end
  measure($sformatf(
          "beam %0d COMMIT_BUSY read %0d in cycle %0d (%0d after cycle %0d), last read set in %0d",
          beam,
          data[AYB_BEAM_ST_COMMIT_BIT],
          apb_done_cycle - 1,
          apb_done_cycle - 1 - reference,
          reference,
          busy_read
          ));
endtask

function automatic longint meet_beam0_last();
  return meet_end_cycle(0, 0) + MEET_SOLVE_BEAM0;
endfunction

function automatic longint meet_both_last();
  return meet_end_cycle(0, 0) + MEET_SOLVE_BOTH;
endfunction

// SINGLE AND COMMIT AT THE END OF THE SOLVE
// SINGLE is ignored at beam 0's last write and one cycle before the solve ends,
// and taken in the cycle in which it ends or one cycle later. A commit taken
// while the solve runs waits for the engine to become idle and is used by a
// window started just after. One taken after the start beat of a window waits
// until that window's solve ends, and one taken in the cycle in which a solve
// ends finds the engine idle and starts at once.
task automatic test_adapt_meet_done_both();
  longint last;
  max_cycles = 140000;
  adapt_setup("adapt_i3", "main", 2'b11, 0);
  adapt_config("k2", 0);
  meet_engine_start(1'b0);

  // window 1
  last = meet_both_last();
  meet_write(meet_beam0_last(), AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_write(last - 9, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_status_read(last - 5, 0);
  meet_write(last - 1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_write(last + 3, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_start = last + 3;
  meet_status_read(last + MEET_COPY_MAX + 1, 0);
  meet_commit_settle(0, last);
  adapt_wait_solve();
  adapt_collect(2'b11);

  // window 2
  adapt_config("k3", 1);
  adapt_config("k1", 0);
  last = meet_both_last();
  meet_write(last, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_start = last;
  meet_write(last + 4, beam_addr(1, AYB_BEAM_CFG_COMMIT), 32'h1);
  adapt_wait_solve();
  adapt_collect(2'b11);

  // window 3
  last = meet_both_last();
  meet_status_read(last - 7, 1);
  meet_write(last - 3, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_write(last + 1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_start = last + 1;
  meet_status_read(last + MEET_COPY_MAX + 1, 0);
  meet_commit_settle(0, last);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  adapt_wait_solve();
  adapt_collect(2'b11);

  // window 4
  adapt_config("main", 0);
  last = meet_both_last();
  meet_write(last, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  measure($sformatf("commit of beam 0 taken in cycle %0d, where the solve ends", last));
  meet_status_read(last + MEET_COPY_MIN - 1, 0);
  meet_status_read(last + MEET_COPY_MAX + 1, 0);
  meet_commit_settle(0, last);
  adapt_wait_solve();
  adapt_collect(2'b11);
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

// ABORT AT THE END OF THE SOLVE
// Before each window the host fills both shadows with its own values, so a
// word that the engine did not write shows. The abort is taken in the middle
// of beam 1's weights, at beam 0's last write, one cycle before the solve
// ends, in that cycle and one cycle later. Once the engine is idle, both beams
// are made manual and their live banks and shadows are read back.
task automatic test_adapt_meet_abort_both();
  int offsets[5] = '{-33, MEET_SOLVE_BEAM0 - MEET_SOLVE_BOTH, -1, 0, 1};
  longint taken;
  max_cycles = 180000;
  adapt_setup("adapt_i1", "main", 2'b00, 0);
  foreach (offsets[n]) begin
    for (int b = 0; b < AYB_NUM_BEAM; b++) load_shadow(b, 14, 19, 1'b1);
    for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, 1'b1);
    wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
    meet_engine_start(1'b0);
    taken = meet_both_last() + longint'(offsets[n]);
    meet_write(taken, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT);
    measure($sformatf("abort taken %0d cycles after the last write of the solve", offsets[n]));
    adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE", 200);
    tick(40);
    rd_only(AYB_REG_INT_STATUS);
    rd_only(AYB_REG_SOLVE_STATUS);
    rd_only(AYB_REG_SOLVE_CYCLES);
    rd_only(AYB_REG_ENGINE_STATUS);
    tick(64);
    for (int b = 0; b < AYB_NUM_BEAM; b++) begin
      adapt_read_bank(b, 1'b1);
      adapt_read_bank(b, 1'b0);
    end

    // the shadows compared once the host owns them
    for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, 1'b0);
    for (int b = 0; b < AYB_NUM_BEAM; b++) begin
      adapt_read_bank(b, 1'b0);
      adapt_read_bank(b, 1'b1);
    end
    tick(40);
    rd_only(AYB_REG_INT_STATUS);
  end
  tick(100);
endtask

// CLEAR OR ABORT AT EACH BEAM'S SCALE WRITE
// Both beams take part with a zero swap offset, so each swap is due before the
// beam's last shadow write (the scale write, E, SH and TTD in one cycle) and is
// made late, on the beat in the cycle of that write. One request per solve,
// taken in a cycle counted from the window-end beat: a clear of ADAPTIVE around
// beam 0's scale write, a clear of beam 1 just before its slot, at its first
// weight, at its last two weights and around its scale write, and an abort
// around beam 1's scale write. The host loads both shadows before each window,
// so a word that the engine did not write shows when the shadows are read back.
//
// A SINGLE taken in the given cycle starts the window of the next round. The
// host's next access after one taken in cycle t is taken in t + 3 at the
// earliest, so where the solve ends with the request the SINGLE comes three
// cycles later. A clear of beam 0 leaves the end of the solve at beam 1's
// scale write, and there a SINGLE is taken one cycle before the end, where it
// must be ignored, or in the end cycle itself.
localparam int META_CLEAR0 = 0;  // request kinds
localparam int META_CLEAR1 = 1;
localparam int META_ABORT = 2;

// Access taken in cycle taken. An access begun at once after the one before is
// taken three cycles after it, one cycle earlier than meet_before allows.
task automatic meet_meta_access(bit write, logic [15:0] addr, logic [31:0] data, longint taken,
                                longint previous);
  if (taken != previous + 3) meet_before(taken);
  if (write) wr(addr, data);
  else rd_only(addr);
  if (apb_done_cycle != taken + 1)
    fail($sformatf(
         "access 0x%04h meant for cycle %0d completed in cycle %0d", addr, taken, apb_done_cycle));
endtask

task automatic meet_meta_round(int kind, int request, int single_early, int single, bit first);
  longint end_cycle, taken;
  int beam = kind == META_CLEAR0 ? 0 : 1;
  string what;
  for (int b = 0; b < AYB_NUM_BEAM; b++) load_shadow(b, 14, 19, 1'b1);
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, 1'b1);
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  if (first) meet_engine_start(1'b0);
  end_cycle = meet_end_cycle(0, 0);
  taken = end_cycle + longint'(request);

  // request and the SINGLEs around the end of the solve
  meet_meta_access(1'b0, AYB_REG_ENGINE_STATUS, 32'h0, taken - 6, 0);
  meet_meta_access(1'b0, beam_addr(beam, AYB_BEAM_STATUS), 32'h0, taken - 3, taken - 6);
  if (kind == META_ABORT)
    meet_meta_access(1'b1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT, taken, taken - 3);
  else meet_meta_access(1'b1, beam_addr(beam, AYB_BEAM_CTRL), 32'h1, taken, taken - 3);
  what = kind == META_ABORT ? "abort" : $sformatf("clear of beam %0d", beam);
  measure($sformatf(
          "%s taken in c + %0d, window-end beat in cycle c = %0d", what, request, end_cycle));
  if (single_early != 0) begin
    meet_meta_access(1'b1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT,
                     end_cycle + longint'(single_early), taken);
    taken = end_cycle + longint'(single_early);
  end
  if (single != 0) begin
    meet_meta_access(1'b1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT,
                     end_cycle + longint'(single), taken);
    meet_start = end_cycle + longint'(single);
  end
  rd_only(beam_addr(beam, AYB_BEAM_STATUS));
  rd_only(AYB_REG_ENGINE_STATUS);
  rd_only(AYB_REG_INT_STATUS);

  // status once the write phase is over
  tick(80);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  rd_only(AYB_REG_ENGINE_STATUS);
  for (int b = 0; b < AYB_NUM_BEAM; b++) rd_only(beam_addr(b, AYB_BEAM_STATUS));

  // both banks of both beams, the shadows once the host owns them
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, 1'b0);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    adapt_read_bank(b, 1'b0);
    adapt_read_bank(b, 1'b1);
  end
  rd_only(AYB_REG_INT_STATUS);
endtask

task automatic test_adapt_meet_meta();
  int beam0_last = MEET_SOLVE_BEAM0;
  int beam1_last = MEET_SOLVE_BOTH;
  max_cycles = 400000;
  adapt_setup("adapt_i1", "main", 2'b00, 0);

  // beam 1 before its slot, at its first weight, its last two and its scale
  meet_meta_round(META_CLEAR1, beam0_last + 1, 0, beam0_last + 4, 1'b1);
  meet_meta_round(META_CLEAR1, beam0_last + 2, 0, beam0_last + 5, 1'b0);
  meet_meta_round(META_CLEAR1, beam1_last - 2, 0, beam1_last + 1, 1'b0);
  meet_meta_round(META_CLEAR1, beam1_last - 1, 0, beam1_last + 2, 1'b0);
  meet_meta_round(META_CLEAR1, beam1_last, 0, beam1_last + 3, 1'b0);
  meet_meta_round(META_CLEAR1, beam1_last + 1, 0, beam1_last + 4, 1'b0);

  // beam 0 around its scale write
  meet_meta_round(META_CLEAR0, beam0_last - 1, beam1_last - 1, beam1_last + 2, 1'b0);
  meet_meta_round(META_CLEAR0, beam0_last, 0, beam1_last, 1'b0);
  meet_meta_round(META_CLEAR0, beam0_last + 1, beam1_last - 1, beam1_last + 2, 1'b0);

  // abort around beam 1's scale write
  meet_meta_round(META_ABORT, beam1_last - 1, 0, beam1_last + 2, 1'b0);
  meet_meta_round(META_ABORT, beam1_last, 0, beam1_last + 3, 1'b0);
  meet_meta_round(META_ABORT, beam1_last + 1, 0, 0, 1'b0);
  tick(100);
endtask

// CONFIGURATION POINT AT THE END OF THE SOLVE
// At interval 270 the next window starts long before the solve of both beams
// ends, so that end is the configuration point of the next solve. A commit
// taken at beam 0's last write, one cycle before the end or in it is used by
// the next solve, and one taken a cycle after it waits for the point after.
task automatic test_adapt_meet_point_both();
  longint last;
  max_cycles = 95000;
  adapt_setup("adapt_i3", "main", 2'b11, 0, AYB_WIN_INTERVAL_MIN);
  adapt_config("k2", 0);
  adapt_config("k3", 1);
  meet_engine_start(1'b1);

  // first solve
  last = meet_end_cycle(0, AYB_WIN_INTERVAL_MIN) + MEET_SOLVE_BOTH;
  meet_write(meet_end_cycle(0, AYB_WIN_INTERVAL_MIN) + MEET_SOLVE_BEAM0, beam_addr(
             0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_write(last, beam_addr(1, AYB_BEAM_CFG_COMMIT), 32'h1);
  adapt_wait_solve();
  adapt_collect(2'b11);
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_wait_commit(b);
  adapt_config("k1", 0);
  adapt_config("k2", 1);

  // second solve
  last = meet_end_cycle(1, AYB_WIN_INTERVAL_MIN) + MEET_SOLVE_BOTH;
  meet_write(last - 1, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  adapt_wait_solve();
  adapt_collect(2'b11);

  // third solve
  last = meet_end_cycle(2, AYB_WIN_INTERVAL_MIN) + MEET_SOLVE_BOTH;
  meet_write(last + 1, beam_addr(1, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_status_read(last + 1000, 1);
  adapt_wait_solve();
  adapt_collect(2'b11);

  // fourth solve, still with the earlier set of beam 1
  adapt_wait_solve();
  adapt_collect(2'b11);
  adapt_stop();
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_wait_commit(b);
  tick(100);
endtask

// SHARED PIVOT FAULT AT THE LAST INDEX
// The lane sample of element 15 three positions before every snapshot is
// zero, so z[63] = x_15[p - 3] is zero in every snapshot of the window while
// the other 63 entries keep their full rank. With zero loading D[63] stays
// exactly zero, and the shared factorization faults at pivot 63 and nowhere
// earlier. The start beat is placed by the cycle of the SINGLE write.
task automatic test_adapt_pivot_last();
  longint taken;
  longint offset;
  longint unsigned start;
  int blank;
  max_cycles = 60000;
  adapt_setup("adapt_i1", "main", 2'b11, 0);
  wr(AYB_REG_LOADING, 32'h0);
  if (adapt_beats % AYB_SNAP_PERIOD != 0)
    fail($sformatf("scenario of %0d beats does not repeat the snapshot phase", adapt_beats));

  // blank element 15 at position p - 3 of every snapshot p
  // The source has already counted the beat on the ports in this cycle, and the
  // beat count takes it at the falling edge.
  meet_ref_last_beat();
  offset = plant_time - 2 * longint'(reg_beats + 1);
  taken  = cycle + 40;
  start  = 2 * (reg_beats - 1) + 2 * longint'(taken - last_beat_cycle);
  blank  = int'(((longint'(start) + offset - 4) / 2) % AYB_SNAP_PERIOD);
  for (int beat = blank; beat < adapt_beats; beat += AYB_SNAP_PERIOD)
    adapt_stim[beat][64*15+32+:32] = 32'h0;
  measure($sformatf(
          "start position %0d, element 15 lane 1 zero in stimulus beats %0d mod %0d",
          start,
          blank,
          AYB_SNAP_PERIOD
          ));

  meet_write(taken, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_start = taken;
  adapt_wait_solve();
  adapt_collect(2'b11);
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

// FAULTED BEAM LEAVING BEFORE THE STATUS IS TAKEN
// Beam 1 commits a zero constraint column, so its Gram pivot fails and it falls
// back to its quiescent set, while beam 0 solves. With a zero offset beam 1
// swaps on the beat of its last write, the last write of the solve. Its
// ADAPTIVE is cleared two cycles later, one cycle before the write phase ends
// and the status is taken, so beam 1 is not reported: cause 0 and no
// BEAM1_FAULT. The fallback stays live, and nothing is discarded.
localparam int MEET_LEAVE_AFTER = 2;  // clear after the last write of the solve

task automatic test_adapt_leave_fault();
  max_cycles = 45000;
  adapt_setup("adapt_i2", "zero1", 2'b11, 0);
  meet_engine_start(1'b0);
  meet_write(meet_both_last() + MEET_LEAVE_AFTER, beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  measure($sformatf(
          "beam 1 made manual %0d cycles after the last shadow write of the solve", MEET_LEAVE_AFTER
          ));
  tick(40);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  adapt_wait_solve();
  rd_only(AYB_REG_INT_STATUS);
  adapt_read_bank(1, 1'b1);
  adapt_read_bank(1, 1'b0);
  adapt_collect(2'b01);
  rd_only(AYB_REG_SOLVE_STATUS);
  tick(100);
endtask

task automatic run_meet_end_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_meet_done_both": test_adapt_meet_done_both();
    "adapt_meet_abort_both": test_adapt_meet_abort_both();
    "adapt_meet_meta": test_adapt_meet_meta();
    "adapt_meet_point_both": test_adapt_meet_point_both();
    "adapt_pivot_last": test_adapt_pivot_last();
    "adapt_leave_fault": test_adapt_leave_fault();
    default: known = 1'b0;
  endcase
endtask
