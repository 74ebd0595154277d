// COMMIT_BUSY AT ITS BOUNDS
// Beam 0 solves alone and beam 1 stays manual. A commit's copy starts in the
// cycle after the engine becomes idle, or a few cycles after the configuration
// point that takes it, and COMMIT_BUSY reads clear from 257 cycles after that.

localparam int COMMIT_GAP = 400;  // lane gap before the start beat, longer than a commit copy
localparam int COMMIT_PHASE_END = 13682;  // window-end beat to the end of the write phase, beam 0 alone

// BEAM_STATUS of one beam from cycle first, back to back, at least up to cycle
// through and then until COMMIT_BUSY reads clear or a read is taken after limit
task automatic commit_busy_poll(int beam, longint first, longint through, longint limit,
                                longint reference, string what);
  logic [31:0] data;
  longint taken = 0;
  longint busy_read = 0;
  longint clear_read = 0;
  int changes = 0;
  bit previous = 1'b1;
  meet_before(first);
  forever begin
    rd(beam_addr(beam, AYB_BEAM_STATUS), data);
    taken = apb_done_cycle - 1;
    if (data[AYB_BEAM_ST_COMMIT_BIT] != previous) changes++;
    previous = data[AYB_BEAM_ST_COMMIT_BIT];
    if (previous) busy_read = taken;
    else if (clear_read == 0) clear_read = taken;
    if (taken >= through && !previous || taken > limit) break;
  end
  measure($sformatf(
          "beam %0d COMMIT_BUSY after %s in cycle %0d: %s, first read clear in cycle %0d (%0d after), %0d changes in reads from cycle %0d to %0d",
          beam,
          what,
          reference,
          busy_read == 0 ? "no read set" : $sformatf(
              "last read set in cycle %0d (%0d after)", busy_read, busy_read - reference
          ),
          clear_read,
          clear_read - reference,
          changes,
          first,
          taken
          ));
endtask

// COMMIT WAITING FOR A SOLVE OF BEAM 0 ALONE
// The commit is taken during the window, during the solve and one cycle
// before the solve ends, so it waits until the engine becomes idle after the
// end of the solve. No window follows. Each round reads BEAM_STATUS three
// times back to back, one cycle later than the round before, so the three
// rounds together read every cycle from 255 to 263 after the end, where the
// bit clears.
task automatic test_adapt_commit_bound();
  string variant;
  longint last;
  longint taken;
  longint read_at;
  logic [31:0] data;
  logic [2:0] busy;
  max_cycles = 110000;
  adapt_setup("adapt_i3", "main", 2'b01, 0);
  for (int round = 0; round < 3; round++) begin
    case (round)
      0: variant = "k2";
      1: variant = "k3";
      default: variant = "k1";
    endcase
    adapt_config(variant, 0);
    meet_engine_start(1'b0);
    last = meet_end_cycle(0, 0) + MEET_SOLVE_BEAM0;
    case (round)
      0: taken = meet_start + 2000;
      1: taken = last - 5000;
      default: taken = last - 1;
    endcase
    meet_write(taken, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
    measure($sformatf(
            "round %0d: commit of beam 0 taken in cycle %0d, %0d cycles before the solve ends in cycle %0d",
            round,
            taken,
            last - taken,
            last
            ));
    meet_before(last + 255 + longint'(round));
    for (int n = 0; n < 3; n++) begin
      read_at = last + 255 + longint'(round + 3 * n);
      rd(beam_addr(0, AYB_BEAM_STATUS), data);
      if (apb_done_cycle != read_at + 1)
        fail($sformatf(
             "BEAM_STATUS read meant for cycle %0d completed in cycle %0d", read_at, apb_done_cycle
             ));
      busy[n] = data[AYB_BEAM_ST_COMMIT_BIT];
    end
    measure($sformatf(
            "round %0d: COMMIT_BUSY read %0d, %0d and %0d in cycles %0d, %0d and %0d after the end",
            round,
            busy[0],
            busy[1],
            busy[2],
            255 + round,
            258 + round,
            261 + round
            ));
    commit_busy_poll(0, last + 270, last + 270, last + 600, last, "the end of the solve");
    adapt_wait_solve();
    adapt_collect(2'b01);
  end
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

// COMMIT BEHIND A SINGLE WHOSE WINDOW HAS NOT STARTED
// The lanes go quiet for COMMIT_GAP cycles, and SINGLE is written in the gap
// with the engine idle, so its window starts at the first beat behind the gap.
// In the first round the commit follows the SINGLE, in the second it comes
// first. BEAM_STATUS is read in every third cycle from 257 or 255 cycles after
// the commit to the start beat, and on until COMMIT_BUSY clears.
task automatic test_adapt_commit_gap();
  longint first;
  longint single_taken;
  longint commit_taken;
  max_cycles = 80000;
  adapt_setup("adapt_i3", "main", 2'b01, 0);
  for (int round = 0; round < 2; round++) begin
    adapt_config(round == 0 ? "k2" : "k3", 0);
    first = cycle + 20;
    single_taken = first + (round == 0 ? 2 : 6);
    commit_taken = first + (round == 0 ? 6 : 2);
    fork
      gap_lanes(first, COMMIT_GAP);
      begin
        if (round == 0) begin
          meet_write(single_taken, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
          meet_write(commit_taken, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
        end else begin
          meet_write(commit_taken, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
          meet_write(single_taken, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
        end
        meet_status_read(commit_taken + 100, 0);
        commit_busy_poll(0, commit_taken + (round == 0 ? 257 : 255), first + COMMIT_GAP + 3,
                         first + COMMIT_GAP + 700, commit_taken, "the commit");
      end
    join
    meet_start = first + COMMIT_GAP;
    measure($sformatf(
            "round %0d: gap in cycles %0d to %0d, SINGLE taken in cycle %0d, commit of beam 0 in cycle %0d, start beat in cycle %0d",
            round,
            first,
            first + COMMIT_GAP - 1,
            single_taken,
            commit_taken,
            meet_start
            ));
    adapt_wait_solve();
    adapt_collect(2'b01);
  end
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

// COMMIT TAKEN AT A WINDOW'S START BEAT
// RUN at interval 478 puts each start beat 595 cycles after the end of the
// solve before, so a commit of beam 0 taken in between waits for that start
// beat, which is the configuration point of the next solve. BEAM_STATUS is read
// 260 cycles after the start beat in the first round and 261 in the second. In
// the third round RUN is cleared one cycle after the start beat, before the
// copy has started, and BEAM_STATUS is read 260 cycles after the start beat.
// SOLVE_CYCLES of the first solve is read in the first cycle in which it
// changes, the cycle after the write phase ends.
task automatic test_adapt_commit_point();
  longint start_beat;
  longint read_at;
  max_cycles = 100000;
  adapt_setup("adapt_i3", "main", 2'b01, 0, MEET_POINT_INTERVAL);
  meet_engine_start(1'b1);
  for (int round = 0; round < 3; round++) begin
    start_beat = meet_start + longint'(AYB_SNAP_PERIOD * MEET_POINT_INTERVAL * (round + 1));
    meet_before(start_beat - longint'(AYB_SNAP_PERIOD * MEET_POINT_INTERVAL) + 300);
    adapt_config(round == 1 ? "k3" : "k2", 0);
    if (round == 0)
      gap_read(meet_end_cycle(0, MEET_POINT_INTERVAL) + COMMIT_PHASE_END + 1, AYB_REG_SOLVE_CYCLES);
    meet_write(start_beat - 100, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
    if (round == 2) meet_write(start_beat + 1, AYB_REG_ENGINE_CTRL, 32'h0);
    read_at = start_beat + (round == 1 ? 261 : 260);
    meet_status_read(read_at, 0);
    measure($sformatf(
            "round %0d: commit of beam 0 taken 100 cycles before the start beat in cycle %0d, BEAM_STATUS read %0d cycles after it%s",
            round,
            start_beat,
            read_at - start_beat,
            round == 2 ? ", RUN cleared one cycle after it" : ""
            ));
  end
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

task automatic run_commit_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_commit_bound": test_adapt_commit_bound();
    "adapt_commit_gap": test_adapt_commit_gap();
    "adapt_commit_point": test_adapt_commit_point();
    default: known = 1'b0;
  endcase
endtask
