// STATUS AT THE FIRST CYCLE OF EACH CHANGE
// RUN at interval 270 with beam 0 adaptive alone and a zero swap offset, so
// each solve ends at beam 0's last shadow write, its late swap beat is in that
// cycle, and the end of each solve is the configuration point of the next.
// Beam 1 stays manual and commits during each solve, so every commit waits
// for that point. Each pair of windows reads a set of registers one cycle
// before the cycle from which the specification changes them, and then in
// that cycle. Beam 1 is also made adaptive over an armed swap in the first
// window and before the seventh window ends, and both beams leave that solve.

localparam int EDGE_WINDOWS = 6;
localparam int EDGE_PHASE_END = 13682;  // window-end beat to the end of the write phase, beam 0 alone
localparam int EDGE_COPY_START = 3;  // copy of a commit taken at a point, after the phase end
localparam int EDGE_COPY_LENGTH = 256;

// A DISCARD or ARM_CANCEL bit reads set from the third cycle after its write,
// which is the first cycle in which a read can follow the write.
task automatic edge_write_read(longint taken, logic [15:0] addr, logic [31:0] data);
  meet_write(taken, addr, data);
  rd_only(AYB_REG_INT_STATUS);
  if (apb_done_cycle != taken + 4)
    fail($sformatf(
         "INT_STATUS read meant for cycle %0d completed in cycle %0d", taken + 3, apb_done_cycle));
endtask

// arm beam 1 far ahead, then make it adaptive in cycle taken
task automatic edge_cancel(longint taken);
  meet_ref_last_beat();
  arm(1, meet_index_at(taken) + 64'h1_0000_0000);
  edge_write_read(taken, beam_addr(1, AYB_BEAM_CTRL), 32'h3);
endtask

task automatic test_adapt_status_edges();
  longint start;
  longint end_beat;
  longint last;
  longint phase_end;
  longint copy_start;
  int late;
  max_cycles = 130000;
  adapt_setup("adapt_i3", "main", 2'b01, 0, AYB_WIN_INTERVAL_MIN);
  meet_engine_start(1'b1);
  for (int n = 0; n < EDGE_WINDOWS; n++) begin
    late = n % 2;
    start = meet_start + longint'(AYB_SNAP_PERIOD * AYB_WIN_INTERVAL_MIN * n);
    end_beat = meet_end_cycle(n, AYB_WIN_INTERVAL_MIN);
    last = end_beat + MEET_SOLVE_BEAM0;
    phase_end = end_beat + EDGE_PHASE_END;
    copy_start = phase_end + EDGE_COPY_START;

    // beam 1 commit, taken by the point at the end of this solve
    meet_before(start + 13112);
    adapt_config(n % 4 < 2 ? "k2" : "k3", 1);
    meet_write(end_beat - 1500, beam_addr(1, AYB_BEAM_CFG_COMMIT), 32'h1);
    meet_write(end_beat - 100, AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
    measure($sformatf(
            "window %0d: end beat in cycle %0d, last write and swap beat %0d, write phase end %0d, beam 1 copy from %0d, reads %s",
            n,
            end_beat,
            last,
            phase_end,
            copy_start,
            late == 1 ? "in the first cycle of each change" : "one cycle before each change"
            ));

    case (n / 2)
      // WINDOW_END, ARM_CANCEL in the first window, LIVE, AUTO and SHADOW_BUSY at
      // the swap, SOLVE_CYCLES, COMMIT_BUSY
      0: begin
        gap_read(end_beat + 2 + late, AYB_REG_INT_STATUS);
        if (n == 0) begin
          edge_cancel(end_beat + 1000);
          adapt_mode(1, 1'b0);
        end
        gap_read(last + 1 + late, beam_addr(0, AYB_BEAM_STATUS));
        gap_read(phase_end + late, AYB_REG_SOLVE_CYCLES);
        gap_read(copy_start + EDGE_COPY_LENGTH + late, beam_addr(1, AYB_BEAM_STATUS));
      end
      // AUTO after the window end, SWAP and LATE, SOLVE_DONE, BEAM1_COMMIT
      1: begin
        gap_read(end_beat + 2 + late, beam_addr(0, AYB_BEAM_STATUS));
        gap_read(last + 2 + late, AYB_REG_INT_STATUS);
        gap_read(phase_end + 1 + late, AYB_REG_INT_STATUS);
        gap_read(copy_start + EDGE_COPY_LENGTH + 1 + late, AYB_REG_INT_STATUS);
      end
      // live bank across the swap, COMMIT_BUSY again
      default: begin
        gap_read(last + 1 + late, beam_addr(0, AYB_BEAM_LIVE_W));
        gap_read(copy_start + EDGE_COPY_LENGTH + late, beam_addr(1, AYB_BEAM_STATUS));
      end
    endcase
  end

  // both beams leave the seventh solve
  end_beat = meet_end_cycle(EDGE_WINDOWS, AYB_WIN_INTERVAL_MIN);
  meet_write(end_beat - 600, AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  adapt_mode(1, 1'b1);
  edge_write_read(end_beat + 1000, beam_addr(0, AYB_BEAM_CTRL), 32'h1);
  edge_write_read(end_beat + 1020, beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  measure($sformatf(
          "beam 1 made adaptive over an armed swap in cycle %0d, beams 0 and 1 made manual in cycles %0d and %0d",
          meet_end_cycle(
              0, AYB_WIN_INTERVAL_MIN
          ) + 1000,
          end_beat + 1000,
          end_beat + 1020
          ));

  // ABORT_DONE in the cycle from which it reads set
  meet_write(cycle + 20, AYB_REG_ENGINE_CTRL, 32'h0);
  gap_read(apb_done_cycle - 1 + 4, AYB_REG_INT_STATUS);
  tick(100);
endtask

// SOLVE_STATUS AT ITS CHANGES
// RUN at interval 270 with a zero swap offset and the zero1 set, whose second
// constraint column of beam 1 is zero, so beam 1's own Gram solve faults in
// every solve in which it takes part and beam 0 solves cleanly. Beam 1 takes
// part in the first and third solves and not in the second, so the status
// word changes at the end of each. SOLVE_STATUS is read in the cycle after the
// first cycle of the first change, in the cycle before the second and in the
// first cycle of the third.
localparam int EDGE_PHASE_END_BOTH = 13746;  // window-end beat to the write phase end, both beams

task automatic edge_solve_status(longint taken, bit beam1_fault, string when);
  logic [31:0] data;
  meet_before(taken);
  rd(AYB_REG_SOLVE_STATUS, data);
  if (apb_done_cycle != taken + 1)
    fail($sformatf(
         "SOLVE_STATUS read meant for cycle %0d completed in cycle %0d", taken, apb_done_cycle));
  measure($sformatf("SOLVE_STATUS 0x%08h %s, read in cycle %0d", data, when, taken));
  reg_expect(
      data[AYB_SOL_ST_BEAM1_FAULT_BIT] == beam1_fault && !data[AYB_SOL_ST_SHARED_FAULT_BIT]
             && data[AYB_SOL_ST_BEAM1_CAUSE_LSB+:4] ==
             (beam1_fault ? AYB_CAUSE_GRAM_PIVOT : AYB_CAUSE_NONE),
      $sformatf("SOLVE_STATUS 0x%08h %s, beam 1 fault %0d expected", data, when, beam1_fault));
endtask

task automatic test_adapt_status_change();
  longint end_beat;
  max_cycles = 80000;
  adapt_setup("adapt_i2", "zero1", 2'b11, 0, AYB_WIN_INTERVAL_MIN);
  meet_engine_start(1'b1);

  // first solve, both beams
  end_beat = meet_end_cycle(0, AYB_WIN_INTERVAL_MIN);
  edge_solve_status(end_beat + EDGE_PHASE_END_BOTH + 2, 1'b1,
                    "in the cycle after the first solve's values show");
  edge_solve_status(end_beat + EDGE_PHASE_END_BOTH + 100, 1'b1, "after the first solve");
  adapt_mode(1, 1'b0);

  // second solve, beam 0 alone
  end_beat = meet_end_cycle(1, AYB_WIN_INTERVAL_MIN);
  meet_write(end_beat + 10, beam_addr(1, AYB_BEAM_CTRL), 32'h3);
  edge_solve_status(end_beat + EDGE_PHASE_END, 1'b1,
                    "in the cycle before the second solve's values show");
  edge_solve_status(end_beat + EDGE_PHASE_END + 4, 1'b0, "after the second solve");

  // third solve, both beams
  end_beat = meet_end_cycle(2, AYB_WIN_INTERVAL_MIN);
  edge_solve_status(end_beat + EDGE_PHASE_END_BOTH + 1, 1'b1,
                    "in the first cycle of the third solve's values");
  adapt_stop();
  tick(100);
  rd_only(AYB_REG_INT_STATUS);
endtask

// STATUS BITS AT THE CYCLE IN WHICH THEY READ SET
// The stream is off except for single beats, so each event has one known
// cycle. INT_STATUS or ELEM_SAT is read in the cycle before the bit reads set
// and, after a clear, in that cycle. With every enable set, the first read
// completes in the cycle in which the bit reads set, so its logged irq must be
// high. A commit is met by reads and writes around the end of its copy, and
// each abort is taken with the engine idle, at the end of the test.
localparam int EDGE_MISMATCH_FROM = 2;  // partial beat to LANE_MISMATCH
localparam int EDGE_ELEM_SAT_FROM = 5;  // beat to ELEM_SAT
localparam int EDGE_OVERFLOW_FROM = AYB_LATENCY + 1;  // lane beat to BEAMb_OVERFLOW
localparam int EDGE_SWAP_FROM = 3;  // swap beat to SWAP and LATE
localparam int EDGE_ABORT_FROM = 4;
localparam int EDGE_COMMIT_END = 258;  // idle commit to the first cycle of COMMIT_BUSY low
localparam int EDGE_GAP = 24;
localparam int EDGE_SWAP_DECIDE = 1;  // swap beat to the last read of the old roles
// BEAM_STATUS reads after the swap beat: ARMED and the old LIVE, the new LIVE,
// and both sides of the end of SHADOW_BUSY
localparam int EDGE_STATUS_AFTER[4] = '{1, 2, 8, 9};

// one beat in cycle at, with every lane valid or some
task automatic edge_beat(longint at, bit partial);
  meet_before(at);
  mismatch_permille = partial ? 1000 : 0;
  stream_on = 1'b1;
  @(posedge clk);
  #1 stream_on = 1'b0;
  mismatch_permille = 0;
endtask

task automatic edge_beat_read(bit partial, int from, int offset, logic [15:0] addr);
  longint at;
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  wr(AYB_REG_ELEM_SAT, 32'hFFFF);
  at = cycle + EDGE_GAP;
  fork
    edge_beat(at, partial);
    gap_read(at + longint'(from + offset), addr);
  join
  tick(EDGE_GAP);
endtask

// a clear taken in the cycle before LANE_MISMATCH reads set, or in that cycle
task automatic edge_clear(int offset);
  longint at;
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  at = cycle + EDGE_GAP;
  fork
    edge_beat(at, 1'b1);
    meet_write(at + longint'(EDGE_MISMATCH_FROM + offset), AYB_REG_INT_STATUS,
               32'h1 << AYB_INT_LANE_MISMATCH);
  join
  rd_only(AYB_REG_INT_STATUS);
  tick(EDGE_GAP);
endtask

// the beam's next beat carries the armed index, or comes after it
task automatic edge_swap(int beam, bit late, int offset);
  arm(beam, late ? tb_count - 2 : tb_count);
  edge_beat_read(1'b0, EDGE_SWAP_FROM, offset, AYB_REG_INT_STATUS);
endtask

// a swap beat in cycle s, then one read taken in s + offset
task automatic edge_swap_read(int beam, int offset, logic [15:0] addr);
  arm(beam, tb_count);
  edge_beat_read(1'b0, 0, offset, beam_addr(beam, addr));
endtask

// commit taken in cycle t, then one access at t + EDGE_COMMIT_END + offset
task automatic edge_commit(int beam, int offset, logic [15:0] addr, bit write);
  longint taken;
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  taken = cycle + EDGE_GAP;
  meet_write(taken, beam_addr(beam, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_before(taken + longint'(EDGE_COMMIT_END + offset));
  if (write) wr(addr, 32'h1);
  else rd_only(addr);
  rd_only(AYB_REG_INT_STATUS);
  tick(EDGE_GAP);
endtask

task automatic test_int_edges();
  int offsets[2] = '{-1, 0};
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  wr(AYB_REG_INT_ENABLE, REG_INT_ALL);
  stream_on = 1'b1;
  tick(40);
  stream_on = 1'b0;
  tick(EDGE_GAP);

  // lane events
  foreach (offsets[n]) begin
    edge_beat_read(1'b1, EDGE_MISMATCH_FROM, offsets[n], AYB_REG_INT_STATUS);
    edge_clear(offsets[n]);
  end
  for (int e = 0; e < AYB_NUM_ELEM; e++) wr(elem_addr(e, AYB_ELEM_CAL), 32'h0000_7FFF);
  random_bits = 16;
  foreach (offsets[n]) begin
    edge_beat_read(1'b0, EDGE_ELEM_SAT_FROM, offsets[n], AYB_REG_INT_STATUS);
    edge_beat_read(1'b0, EDGE_ELEM_SAT_FROM, offsets[n], AYB_REG_ELEM_SAT);
  end
  for (int e = 0; e < AYB_NUM_ELEM; e++) wr(elem_addr(e, AYB_ELEM_CAL), 32'h0000_4000);
  random_bits = 15;

  // swaps on time and late, then a swap to full-scale weights whose beat saturates
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    enable_beam(b, 1'b1);
    foreach (offsets[n]) begin
      edge_swap(b, 1'b0, offsets[n]);
      edge_swap(b, 1'b1, offsets[n]);
    end
    foreach (offsets[n]) begin
      load_shadow(b, 16, 0, 1'b0);
      arm(b, tb_count);
      edge_beat_read(1'b0, EDGE_OVERFLOW_FROM, offsets[n], AYB_REG_INT_STATUS);
    end

    // the roles of the two banks, ARMED and SHADOW_BUSY around a swap
    foreach (EDGE_STATUS_AFTER[n]) edge_swap_read(b, EDGE_STATUS_AFTER[n], AYB_BEAM_STATUS);
    for (int offset = EDGE_SWAP_DECIDE; offset <= EDGE_SWAP_DECIDE + 1; offset++) begin
      edge_swap_read(b, offset, AYB_BEAM_LIVE_W);
      edge_swap_read(b, offset, AYB_BEAM_SHADOW_W);
    end
    enable_beam(b, 1'b0);
  end

  // arm cancelled by ADAPTIVE, read in the first cycle possible after the write
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    wr(AYB_REG_INT_STATUS, REG_INT_ALL);
    arm(b, tb_count + 64'h1_0000);
    edge_write_read(cycle + EDGE_GAP, beam_addr(b, AYB_BEAM_CTRL), 32'h2);
    wr(beam_addr(b, AYB_BEAM_CTRL), 32'h0);
  end

  // idle commits: COMMIT_BUSY, a pending write, BEAMb_COMMIT, a second commit and a CFG_C read
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    foreach (offsets[n]) begin
      edge_commit(b, offsets[n], beam_addr(b, AYB_BEAM_STATUS), 1'b0);
      edge_commit(b, offsets[n], beam_addr(b, AYB_BEAM_CFG_K), 1'b1);
      edge_commit(b, offsets[n] + 1, AYB_REG_INT_STATUS, 1'b0);
    end
    foreach (offsets[n]) begin
      edge_commit(b, offsets[n], beam_addr(b, AYB_BEAM_CFG_COMMIT), 1'b1);
      tick(EDGE_COMMIT_END);
    end
    edge_commit(b, -EDGE_COMMIT_END / 2, beam_addr(b, AYB_BEAM_CFG_C), 1'b0);
  end

  // aborts with the engine idle
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  edge_write_read(cycle + EDGE_GAP, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  meet_write(cycle + EDGE_GAP, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT);
  gap_read(apb_done_cycle - 1 + EDGE_ABORT_FROM, AYB_REG_INT_STATUS);
  tick(EDGE_GAP);
endtask

task automatic run_edges_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_status_edges": test_adapt_status_edges();
    "adapt_status_change": test_adapt_status_change();
    "int_edges": test_int_edges();
    default: known = 1'b0;
  endcase
endtask
