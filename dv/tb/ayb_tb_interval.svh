// WIN_INTERVAL WRITTEN BEHIND THE COUNT
// RUN with beam 0 adaptive alone and a zero swap offset. Three writes of
// WIN_INTERVAL move the next window start, each between two window ends, and
// the stream has no gaps, so a beat's count since the start beat is its cycle
// less that of the start beat. The first write is taken in the cycle of the
// beat that its new interval makes the start beat, the second one cycle after
// it and the third 20 beats into a period past its interval. The interval is
// raised again during the first two new windows. Constraint RAMs of both beams are read
// back to back after the first start beat, while the engine loads its
// committed copies, and across a commit copy of beam 0 taken at the end of the
// first solve. Beam 0 commits again during the next two windows, and further
// commits are requested in the middle and the last cycle of the second copy
// and in the cycle after the third. WIN_END is read next to each window end,
// and ENGINE_STATUS on either side of the cycles in which its fields change.

localparam int INTERVAL_HIGH = 563;
localparam int INTERVAL_TOP = 1023;
localparam int INTERVAL_LOW = 270;
localparam int INTERVAL_FAR = 300;  // periods counted before the third write
localparam int INTERVAL_PHASE_END = 13682;  // window-end beat to the end of the write phase, beam 0 alone
localparam int INTERVAL_WRITE_PHASE = 13613;  // window-end beat to the first cycle of the write phase
localparam int INTERVAL_COPY_START = 3;  // copy of a commit taken at a point, after the phase end
localparam logic [31:0] INTERVAL_PRESET_HIGH = 32'h0000_1234;
localparam int INTERVAL_COPY_LENGTH = 256;  // copy start to the cycle in which the commit takes effect

// constraint RAM reads of both beams, back to back, up to cycle through
task automatic interval_ram_reads(longint first, longint through);
  int n = 0;
  meet_before(first);
  while (cycle < through) begin
    if (n % 4 < 2) rd_only(beam_addr(n % 2, AYB_BEAM_CFG_C + 16'(4 * (n % 256))));
    else rd_only(beam_addr(n % 2, AYB_BEAM_CFG_QW + 16'(4 * (n % 64))));
    n++;
  end
  measure($sformatf("%0d constraint RAM reads in cycles %0d to %0d", n, first, cycle));
endtask

// WIN_END read in the cycle before the new index shows, or in the first cycle that shows it
task automatic interval_end_reads(longint end_beat, bit first_new);
  meet_write(end_beat - 100, AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  gap_read(end_beat + (first_new ? 2 : 1), AYB_REG_WIN_END_LO);
  rd_only(AYB_REG_WIN_END_HI);
  rd_only(AYB_REG_WIN_END_LO);
  rd_only(AYB_REG_WIN_END_HI);
  rd_only(AYB_REG_INT_STATUS);
endtask

task automatic interval_write(longint taken, int interval, longint start, longint next_start);
  meet_write(taken, AYB_REG_WIN_INTERVAL, 32'(interval));
  measure($sformatf(
          "WIN_INTERVAL %0d taken in cycle %0d, beat %0d after the start beat in cycle %0d, next start beat expected in cycle %0d",
          interval,
          taken,
          taken - start,
          start,
          next_start
          ));
endtask

task automatic test_adapt_interval_behind();
  longint start[4];
  longint end_beat;
  longint copy_start;
  max_cycles = 90000;
  adapt_setup("adapt_i3", "main", 2'b01, 0, INTERVAL_HIGH);
  meet_engine_start(1'b1);
  start[0] = meet_start;
  interval_ram_reads(start[0] + 5, start[0] + 700);

  // beam 0 commit, taken at the end of the first solve
  adapt_config("k2", 0);
  meet_write(start[0] + 3000, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  interval_end_reads(start[0] + MEET_END_BEATS, 1'b0);
  gap_read(start[0] + MEET_END_BEATS + 141, AYB_REG_ENGINE_STATUS);
  gap_read(start[0] + MEET_END_BEATS + 403, AYB_REG_ENGINE_STATUS);

  // written in the cycle of the beat that becomes the start beat
  start[1] = start[0] + longint'(AYB_SNAP_PERIOD * INTERVAL_LOW);
  interval_write(start[1], INTERVAL_LOW, start[0], start[1]);
  meet_write(start[1] + 1000, AYB_REG_WIN_INTERVAL, 32'(INTERVAL_HIGH));

  // end of the first solve, copy of the commit and load of the second solve
  end_beat = start[0] + MEET_END_BEATS;
  gap_read(end_beat + INTERVAL_WRITE_PHASE - 1, AYB_REG_ENGINE_STATUS);
  gap_read(end_beat + MEET_SOLVE_BEAM0 - 1, AYB_REG_ENGINE_STATUS);
  gap_read(end_beat + INTERVAL_PHASE_END - 2, AYB_REG_ENGINE_STATUS);
  copy_start = end_beat + INTERVAL_PHASE_END + INTERVAL_COPY_START;
  interval_ram_reads(copy_start - 1, copy_start + 900);
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  adapt_config("k3", 0);
  meet_write(copy_start + 2500, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  interval_end_reads(start[1] + MEET_END_BEATS, 1'b1);
  gap_read(start[1] + MEET_END_BEATS + 142, AYB_REG_ENGINE_STATUS);
  gap_read(start[1] + MEET_END_BEATS + 404, AYB_REG_ENGINE_STATUS);

  // written one beat after the start beat that the new interval gives
  start[2] = start[1] + longint'(AYB_SNAP_PERIOD * (INTERVAL_LOW + 1));
  interval_write(start[1] + longint'(AYB_SNAP_PERIOD * INTERVAL_LOW) + 1, INTERVAL_LOW, start[1],
                 start[2]);
  gap_read(start[2] + 1, AYB_REG_ENGINE_STATUS);
  meet_write(start[2] + 1000, AYB_REG_WIN_INTERVAL, 32'(INTERVAL_TOP));

  // end of the second solve, commits while its copy runs, load of the third solve
  end_beat = start[1] + MEET_END_BEATS;
  gap_read(end_beat + INTERVAL_WRITE_PHASE, AYB_REG_ENGINE_STATUS);
  gap_read(end_beat + MEET_SOLVE_BEAM0, AYB_REG_ENGINE_STATUS);
  gap_read(end_beat + INTERVAL_PHASE_END - 1, AYB_REG_ENGINE_STATUS);
  copy_start = end_beat + INTERVAL_PHASE_END + INTERVAL_COPY_START;
  meet_write(copy_start + 100, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_write(copy_start + INTERVAL_COPY_LENGTH, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  interval_ram_reads(copy_start + INTERVAL_COPY_LENGTH + 6, copy_start + 800);
  adapt_config("main", 0);
  meet_write(copy_start + 3000, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);

  // counter preset, so that WIN_END_HI changes at the next window end
  wr(AYB_REG_COUNTER_HI, INTERVAL_PRESET_HIGH);
  wr(AYB_REG_COUNTER_LO, 32'h0);
  interval_end_reads(start[2] + MEET_END_BEATS, 1'b0);

  // written 20 beats into the period after the one counted
  start[3] = start[2] + longint'(AYB_SNAP_PERIOD * (INTERVAL_FAR + 1));
  interval_write(start[2] + longint'(AYB_SNAP_PERIOD * INTERVAL_FAR) + 20, INTERVAL_LOW, start[2],
                 start[3]);
  gap_read(start[3] + 2, AYB_REG_ENGINE_STATUS);
  end_beat   = start[3] + MEET_END_BEATS;

  // commit in the cycle after the third copy ends
  copy_start = start[2] + MEET_END_BEATS + INTERVAL_PHASE_END + INTERVAL_COPY_START;
  meet_write(copy_start + INTERVAL_COPY_LENGTH + 1, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  interval_end_reads(end_beat, 1'b1);
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  adapt_stop();
  tick(100);
  rd_only(AYB_REG_INT_STATUS);
endtask

task automatic run_interval_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_interval_behind": test_adapt_interval_behind();
    default: known = 1'b0;
  endcase
endtask
