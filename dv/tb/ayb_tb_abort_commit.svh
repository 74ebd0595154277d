// COMMITS AFTER AN ABORT WITH RUN KEPT HIGH
// ENGINE_CTRL is written with RUN and ABORT together, so RUN keeps reading 1
// while no window starts, and the engine is idle from the cycle after the
// abort. Beam 0 solves alone at interval 270 and the lanes carry a beat in
// every cycle. A commit taken during a solve waits for the next configuration
// point, so the abort starts its copy two cycles after itself. A commit taken
// 3 to 40 cycles after an abort, or thousands of cycles later and past the
// start that the interval would give, starts its copy in the next cycle.
// BEAM_STATUS is read back to back across the cycle in which COMMIT_BUSY
// clears, one cycle later than in the round before. Then RUN is cleared and
// set again, windows start, and a commit waits for a configuration point.
// Last, RUN and ABORT are written together with RUN low, which starts no
// window either.

localparam int ABORT_INTERVAL = 270;
localparam logic [31:0] ABORT_WITH_RUN = 32'h1 << AYB_ENG_RUN_BIT | 32'h1 << AYB_ENG_ABORT_BIT;
localparam int ABORT_SOLVE_COMMIT = 1000;  // window-end beat to the commit during the solve
localparam int ABORT_SOLVE_ABORT = 2000;  // that commit to the abort
localparam int ABORT_RUN_CYCLES = 100;  // start beat to the abort of a restarted window
localparam int ABORT_DELAYS[5] = '{3, 4, 5, 6, 40};
localparam int ABORT_LATER = 4000;
localparam int ABORT_PHASE_END = 13682;  // window-end beat to the end of the write phase, beam 0 alone
localparam int ABORT_COPY_FROM_PHASE = 3;

// BEAM_STATUS of beam 0 around the end of a copy that starts in reference + 1,
// then INT_STATUS and ENGINE_STATUS
task automatic abort_commit_reads(longint reference, int phase, string what);
  commit_busy_poll(0, reference + 255 + longint'(phase), reference + 262, reference + 600,
                   reference, what);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_ENGINE_STATUS);
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
endtask

// Commit of beam 0 taken in cycle request. A request three cycles after the
// access before is the earliest that the port takes, so it is begun at once.
task automatic abort_commit_at(longint request);
  if (request > apb_done_cycle + 2) begin
    meet_write(request, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
    return;
  end
  wr(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  if (apb_done_cycle != request + 1)
    fail($sformatf("commit meant for cycle %0d completed in cycle %0d", request, apb_done_cycle));
endtask

// RUN cleared, then set again from 0, which starts a window at once
task automatic abort_restart();
  wr(AYB_REG_ENGINE_CTRL, 32'h0);
  meet_engine_start(1'b1);
endtask

task automatic test_adapt_abort_commit();
  longint taken;
  longint request;
  longint copy_start;
  max_cycles = 140000;
  adapt_setup("adapt_i3", "main", 2'b01, 0, ABORT_INTERVAL);

  // commit waiting for a solve when the abort comes
  meet_engine_start(1'b1);
  for (int round = 0; round < 3; round++) begin
    if (round > 0) abort_restart();
    request = meet_end_cycle(0, 0) + ABORT_SOLVE_COMMIT;
    abort_commit_at(request);
    meet_status_read(request + 300, 0);
    taken = request + ABORT_SOLVE_ABORT;
    meet_write(taken, AYB_REG_ENGINE_CTRL, ABORT_WITH_RUN);
    abort_commit_reads(taken + 1, round,
                       "the first idle cycle after the abort, commit waiting since the solve");
  end

  // commit a few cycles after the abort of a window
  foreach (ABORT_DELAYS[n]) begin
    abort_restart();
    gap_read(meet_start + ABORT_RUN_CYCLES / 2, AYB_REG_ENGINE_STATUS);
    taken = meet_start + ABORT_RUN_CYCLES;
    meet_write(taken, AYB_REG_ENGINE_CTRL, ABORT_WITH_RUN);
    request = taken + longint'(ABORT_DELAYS[n]);
    abort_commit_at(request);
    abort_commit_reads(request, n % 3, $sformatf(
                       "a commit %0d cycles after the abort", ABORT_DELAYS[n]));
  end

  // long after the abort, and past the next start that RUN alone would give
  request = taken + ABORT_LATER;
  abort_commit_at(request);
  abort_commit_reads(request, 2, $sformatf("a commit %0d cycles after the abort", ABORT_LATER));
  request = meet_start + longint'(AYB_SNAP_PERIOD * ABORT_INTERVAL) + ABORT_RUN_CYCLES;
  gap_read(request - 10, AYB_REG_ENGINE_STATUS);
  abort_commit_at(request);
  abort_commit_reads(request, 0, $sformatf("a commit %0d cycles after the abort", request - taken));

  // RUN set again from 0: windows start, and a commit waits for the point
  abort_restart();
  request = meet_start + ABORT_RUN_CYCLES;
  abort_commit_at(request);
  meet_status_read(request + 300, 0);
  gap_read(meet_start + longint'(AYB_SNAP_PERIOD * ABORT_INTERVAL) + 10, AYB_REG_ENGINE_STATUS);
  copy_start = meet_end_cycle(0, 0) + ABORT_PHASE_END + ABORT_COPY_FROM_PHASE;
  meet_status_read(copy_start - 10, 0);
  commit_busy_poll(0, copy_start + 254, copy_start + 262, copy_start + 600, copy_start,
                   "the copy start at the configuration point");
  rd_only(AYB_REG_INT_STATUS);
  wr(AYB_REG_ENGINE_CTRL, 32'h0);
  tick(100);
  rd_only(AYB_REG_INT_STATUS);

  // RUN and ABORT written with RUN low
  taken = cycle + 20;
  meet_write(taken, AYB_REG_ENGINE_CTRL, ABORT_WITH_RUN);
  abort_commit_at(taken + 3);
  abort_commit_reads(taken + 3, 1, "a commit 3 cycles after RUN and ABORT written with RUN low");
  rd_only(AYB_REG_ENGINE_CTRL);
  tick(100);
endtask

task automatic run_abort_commit_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_abort_commit": test_adapt_abort_commit();
    default: known = 1'b0;
  endcase
endtask
