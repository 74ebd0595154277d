// COMMITS AFTER AN ABORT WITH RUN KEPT HIGH
// ABORT is written together with RUN, so RUN stays set. The engine is idle
// from the cycle after the abort and stays idle, because no window starts
// until RUN is set again from 0. A commit waiting at the abort starts its copy
// two cycles after it, and one accepted later starts in the next cycle.
// BEAM_STATUS is read back to back across the cycles in which COMMIT_BUSY
// clears. Beam 0 solves alone and the lanes stream throughout.

localparam int ABORT_COMMIT_MID_WINDOW = 3000;  // start beat to the abort
localparam int ABORT_COMMIT_WAIT = 2000;  // window end to the waiting commit
localparam int ABORT_COMMIT_SOLVE = 5000;  // window end to the abort in mid-solve
localparam logic [31:0] ABORT_KEEP_RUN = 32'h1 << AYB_ENG_RUN_BIT | 32'h1 << AYB_ENG_ABORT_BIT;

task automatic abort_commit_poll(longint request, string what);
  commit_busy_poll(0, request + 254, request + 262, request + 700, request, what);
endtask

task automatic test_adapt_abort_commit();
  int offsets[4] = '{4, 5, 40, 3000};  // the earliest access after the abort is taken 4 cycles after it
  longint abort_taken;
  longint commit_taken;
  max_cycles = 160000;
  adapt_setup("adapt_i3", "main", 2'b01, 0);

  // commit waiting for a solve when the abort comes
  adapt_config("k2", 0);
  meet_engine_start(1'b1);
  commit_taken = meet_end_cycle(0, AYB_WIN_INTERVAL_RST) + ABORT_COMMIT_WAIT;
  abort_taken = meet_end_cycle(0, AYB_WIN_INTERVAL_RST) + ABORT_COMMIT_SOLVE;
  meet_write(commit_taken, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_write(abort_taken, AYB_REG_ENGINE_CTRL, ABORT_KEEP_RUN);
  measure($sformatf("commit of beam 0 in cycle %0d, abort with RUN kept in cycle %0d",
                    commit_taken, abort_taken));
  abort_commit_poll(abort_taken, "the abort with a commit waiting");
  adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE", 200);

  // commits accepted after the abort
  foreach (offsets[round]) begin
    adapt_stop();
    adapt_config(round % 2 == 0 ? "k3" : "k2", 0);
    meet_engine_start(1'b1);
    abort_taken = meet_start + ABORT_COMMIT_MID_WINDOW;
    commit_taken = abort_taken + longint'(offsets[round]);
    meet_write(abort_taken, AYB_REG_ENGINE_CTRL, ABORT_KEEP_RUN);
    meet_write(commit_taken, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
    measure($sformatf("round %0d: abort with RUN kept in cycle %0d, commit of beam 0 %0d cycles after it",
                      round, abort_taken, offsets[round]));
    abort_commit_poll(commit_taken, "a commit behind the abort");
    adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE", 200);
  end
  rd_only(AYB_REG_INT_STATUS);

  // RUN set again from 0, so a commit waits for the configuration point
  adapt_stop();
  adapt_config("k2", 0);
  meet_engine_start(1'b1);
  meet_write(meet_start + ABORT_COMMIT_MID_WINDOW, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_status_read(meet_start + ABORT_COMMIT_MID_WINDOW + 300, 0);
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_wait_commit(0);
  adapt_stop();
  rd_only(AYB_REG_INT_STATUS);
  tick(100);
endtask

task automatic run_abort_commit_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_abort_commit": test_adapt_abort_commit();
    default: known = 1'b0;
  endcase
endtask
