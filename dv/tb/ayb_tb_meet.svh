// REQUESTS THAT MEET
// Each request here is begun one cycle before the cycle in which the block
// must take it, so it meets a beat, a swap, a reset or an engine write in an
// exact cycle. The streams have no gaps unless a test makes one.

localparam int MEET_SOLVE_BEAM0 = 13677;  // SOLVE_CYCLES of beam 0 taking part alone
localparam int MEET_SOLVE_BEAM1 = 13679;  // SOLVE_CYCLES of beam 1 taking part alone
localparam int MEET_SOLVE_BOTH = 13743;  // SOLVE_CYCLES of both beams taking part
localparam int MEET_END_BEATS = AYB_SNAP_PERIOD * (AYB_WIN_SNAPS - 1);  // start to end beat
localparam int MEET_POINT_INTERVAL = 478;  // next start beat 595 cycles after a beam 0 solve

longint meet_ref_cycle = 0;  // a beat cycle and its lane 0 index
longint unsigned meet_ref_index = 0;
longint meet_start = 0;  // cycle of the last window start request

// TIMING
// Return inside cycle taken - 1, so that an access begun now is taken in cycle
// taken (one wait state) or completes in taken + 1.
task automatic meet_before(longint taken);
  @(posedge clk);
  #1;
  while (cycle < taken - 1) begin
    @(posedge clk);
    #1;
  end
  if (cycle != taken - 1)
    fail($sformatf("access meant for cycle %0d set up in cycle %0d", taken, cycle));
endtask

// index of the beat in a cycle, counted from the reference beat without gaps
function automatic longint unsigned meet_index_at(longint at);
  return (meet_ref_index + 64'(2 * (at - meet_ref_cycle))) & 64'hFFFF_FFFF_FFFF;
endfunction

function automatic void meet_ref_last_beat();
  meet_ref_cycle = last_beat_cycle;
  meet_ref_index = last_index;
endfunction

// write taken in cycle taken, with a gap on the lanes in that cycle if asked
task automatic meet_write(longint taken, logic [15:0] addr, logic [31:0] data, bit gap = 1'b0);
  meet_before(taken);
  fork
    wr(addr, data);
    if (gap) begin
      stream_on = 1'b0;
      @(posedge clk);
      #1 stream_on = 1'b1;
    end
  join
  if (apb_done_cycle != taken + 1)
    fail($sformatf(
         "write 0x%04h meant for cycle %0d completed in cycle %0d", addr, taken, apb_done_cycle));
endtask

task automatic meet_stream_setup();
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  random_ingest(8);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    load_shadow(b, 14, 19, 1'b1);
    enable_beam(b, 1'b1);
  end
  stream_on = 1'b1;
  tick(20);
  meet_ref_last_beat();
endtask

// ARM TAKEN AT THE BEAT THAT CARRIES ITS INDEX
// The index is a lane of the beat before, of the beat in the arming cycle or of
// the beat after. In the second round the arming cycle has no beat.
task automatic test_meet_arm();
  int offsets[6] = '{-2, -1, 0, 1, 2, 3};
  longint taken;
  longint unsigned index;
  int beam;
  meet_stream_setup();
  for (int round = 0; round < 2; round++) begin
    for (int n = 0; n < 6; n++) begin
      beam = rng.range(0, 1);
      meet_ref_last_beat();
      taken = cycle + 12;
      index = meet_index_at(taken) + 64'(offsets[n]);
      wr(beam_addr(beam, AYB_BEAM_ARM_HI), 32'(index >> 32));
      meet_write(taken, beam_addr(beam, AYB_BEAM_ARM_LO), 32'(index), round != 0);
      measure($sformatf(
              "beam %0d armed in cycle %0d at the beat index plus %0d%s",
              beam,
              taken,
              offsets[n],
              round != 0 ? ", no beat in that cycle" : ""
              ));
      tick(12);
      load_shadow(beam, 14, rng.range(17, 21), 1'b1);
    end
  end
  tick(40);
  for (int b = 0; b < AYB_NUM_BEAM; b++) rd_only(beam_addr(b, AYB_BEAM_STATUS));
  rd_only(AYB_REG_INT_STATUS);
endtask

// COUNTER PRESET AT THE BEAT OF AN ARMED INDEX
// The preset is taken in the cycle whose beat would carry the armed index, or
// gives that beat the armed index.
task automatic test_meet_preset();
  longint taken;
  longint unsigned armed, preset;
  int beam;
  bit gap;
  meet_stream_setup();
  for (int variant = 0; variant < 8; variant++) begin
    beam  = variant % 2;
    gap   = 1'b0;
    taken = cycle + 20;
    case (variant)
      // the preset lands on the index, on lane 0 and on lane 1
      0: begin
        armed  = meet_index_at(taken) + 64'd2000;
        preset = armed;
      end
      1: begin
        armed  = meet_index_at(taken) + 64'd3001;
        preset = armed - 64'd1;
      end
      // the preset skips the index
      2: begin
        armed  = meet_index_at(taken) + 64'd1000;
        preset = armed + 64'd2;
      end
      3: begin
        armed  = meet_index_at(taken + 1);
        preset = armed + 64'd300;
      end
      // the preset moves the beat that carried the index back
      4: begin
        armed  = meet_index_at(taken);
        preset = armed - 64'd100;
      end
      5: begin
        armed  = meet_index_at(taken) + 64'd1;
        preset = armed - 64'd41;
      end
      // no beat in the preset cycle, the next beat takes the index
      6: begin
        armed  = meet_index_at(taken) + 64'd500;
        preset = armed;
        gap    = 1'b1;
      end
      // one cycle after the beat that carried the index
      default: begin
        armed  = meet_index_at(taken - 1);
        preset = armed - 64'd60;
      end
    endcase
    preset &= 64'hFFFF_FFFF_FFFE;
    arm(beam, armed);
    wr(AYB_REG_COUNTER_HI, 32'(preset >> 32));
    meet_write(taken, AYB_REG_COUNTER_LO, 32'(preset), gap);
    meet_ref_cycle = gap ? taken + 1 : taken;
    meet_ref_index = preset;
    measure($sformatf(
            "variant %0d: beam %0d armed at %0d, preset to %0d in cycle %0d%s",
            variant,
            beam,
            armed,
            preset,
            taken,
            gap ? " without a beat" : ""
            ));
    rd_only(AYB_REG_COUNTER_LO);
    rd_only(AYB_REG_COUNTER_HI);
    tick(120);
    rd_only(beam_addr(beam, AYB_BEAM_STATUS));
    rd_only(AYB_REG_INT_STATUS);
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_BEAM0_LATE | 32'h1 << AYB_INT_BEAM1_LATE);
    load_shadow(beam, 14, rng.range(17, 21), 1'b1);
  end
endtask

// ACCESS HELD THROUGH A RESET
// The host keeps PSEL and PENABLE high while reset is asserted and released,
// so the first cycle out of reset is the first access cycle of the access.
task automatic meet_hold_reset(bit write, logic [15:0] addr, logic [31:0] data, int low_cycles,
                               bit in_setup);
  int waits = 0;
  #(DRIVE_DELAY);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = write;
  paddr = addr;
  pwdata = write ? data : read_pwdata();
  pstrb = write ? 4'hF : 4'h0;
  pprot = 3'b001;
  if (in_setup) begin
    #(HALF_PERIOD / 3);
    rst_n = 1'b0;
  end
  next_cycle(write);
  penable = 1'b1;
  if (!in_setup) begin
    #(HALF_PERIOD / 3);
    rst_n = 1'b0;
  end

  // release at the edge itself, PWDATA of a read a moment later as always
  fork
    begin
      tick(low_cycles);
      rst_n <= 1'b1;
    end
    repeat (low_cycles) next_cycle(write);
  join
  forever begin
    @(negedge clk);
    if (rst_n && pready) break;
    waits++;
    if (waits > APB_WAIT_LIMIT) begin
      fail($sformatf("access to 0x%04h held through reset without PREADY", addr));
      finish_run();
    end
    next_cycle(write);
  end
  apb_done_cycle = cycle;
  measure($sformatf(
          "%s 0x%04h held through reset completes in cycle %0d, pslverr %0d",
          write ? "write" : "read",
          addr,
          cycle,
          pslverr
          ));
  @(posedge clk);
  #(DRIVE_DELAY);
  apb_idle();
endtask

task automatic test_meet_reset_hold();
  meet_stream_setup();
  arm(0, 64'h0);
  arm(1, 64'h1);

  // a write that enables beam 0 from the first beat out of reset
  tick(30);
  meet_hold_reset(1'b1, beam_addr(0, AYB_BEAM_CTRL), 32'h1, 3, 1'b0);
  tick(40);

  // an arm of beam 1 taken at the first beat out of reset
  tick(20);
  wr(beam_addr(1, AYB_BEAM_ARM_HI), 32'h0);
  meet_hold_reset(1'b1, beam_addr(1, AYB_BEAM_ARM_LO), 32'h0, 2, 1'b0);
  enable_beam(1, 1'b1);
  tick(40);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));

  // the sample counter read in the first cycle out of reset
  meet_hold_reset(1'b0, AYB_REG_COUNTER_LO, 32'h0, 4, 1'b0);
  rd_only(AYB_REG_COUNTER_LO);

  // a shadow write, with reset asserted in the setup phase
  meet_hold_reset(1'b1, beam_addr(0, AYB_BEAM_SHADOW_W + 16'h20), 32'h0123_4567, 2, 1'b1);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_W + 16'h20));

  // a constraint read, held by the clear of the constraint RAMs
  meet_hold_reset(1'b0, beam_addr(1, AYB_BEAM_CFG_C + 16'h40), 32'h0, 2, 1'b0);
  rd_only(beam_addr(1, AYB_BEAM_CFG_C + 16'h40));
  for (int b = 0; b < AYB_NUM_BEAM; b++) rd_only(beam_addr(b, AYB_BEAM_CTRL));
  tick(30);
endtask

// ENGINE MEETING POINTS
// The window-end beat of window w of a start request follows from the start
// beat, because the adaptive streams have no gaps. SOLVE_CYCLES after it is
// the cycle of the last shadow write.
function automatic longint meet_end_cycle(int window, int interval);
  return meet_start + longint'(AYB_SNAP_PERIOD) * longint'(window * interval) +
      longint'(MEET_END_BEATS);
endfunction

task automatic meet_engine_start(bit run);
  adapt_start(run);
  meet_start = apb_done_cycle - 1;
endtask

// SETTINGS WRITTEN JUST AFTER A WINDOW END
// SWAP_OFFSET written one cycle after the end beat applies to that window and
// puts its swap on the beat in the cycle of the last shadow write. Beam 1 made
// adaptive five cycles after the end beat does not take part, and LOADING
// written after the read-out has started waits for the next window. A new
// SWAP_OFFSET five cycles after the next end beat waits for the window after,
// in which beam 1 takes no part because it was made manual one cycle after the
// end beat.
task automatic test_adapt_meet_end();
  longint end_cycle;
  max_cycles = 100000;
  adapt_setup("adapt_i3", "main", 2'b01, AYB_SWAP_OFFSET_MAX, AYB_WIN_INTERVAL_MIN);
  meet_engine_start(1'b1);

  end_cycle = meet_end_cycle(0, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 1, AYB_REG_SWAP_OFFSET, 32'(2 * MEET_SOLVE_BEAM0));
  meet_write(end_cycle + 5, beam_addr(1, AYB_BEAM_CTRL), 32'h3);
  meet_write(end_cycle + 150, AYB_REG_LOADING, 32'(2 * adapt_loading));
  tick(2000);
  wr(AYB_REG_SWAP_OFFSET, 32'd28000);
  adapt_wait_solve();
  adapt_collect(2'b01);

  end_cycle = meet_end_cycle(1, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 5, AYB_REG_SWAP_OFFSET, 32'd28600);
  adapt_wait_solve();
  adapt_collect(2'b11);

  end_cycle = meet_end_cycle(2, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 1, beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  adapt_wait_solve();
  adapt_collect(2'b01);
  rd_only(AYB_REG_INT_STATUS);
  adapt_stop();
  tick(100);
endtask

// LEAVING OR ABORTING AT THE LAST SHADOW WRITE
// With a zero offset the swap is late and falls on the beat in the cycle of the
// last write. Beam 0 solves alone, so that write is its own. A clear in that
// cycle keeps the write and stops the swap, and one a cycle later comes after
// the swap.
task automatic test_adapt_meet_last();
  longint last;
  max_cycles = 140000;
  adapt_setup("adapt_i1", "main", 2'b01, 0);
  for (int round = 0; round < 4; round++) begin
    adapt_mode(0, 1'b1);
    wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
    meet_engine_start(1'b0);
    last = meet_end_cycle(0, 0) + MEET_SOLVE_BEAM0;
    case (round)
      0: meet_write(last, beam_addr(0, AYB_BEAM_CTRL), 32'h1);
      1: meet_write(last + 1, beam_addr(0, AYB_BEAM_CTRL), 32'h1);
      2: meet_write(last + 1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT);
      default: meet_write(last - 9, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT);
    endcase
    measure($sformatf(
            "round %0d: request taken %0d cycles after the last shadow write",
            round,
            apb_done_cycle - 1 - last
            ));
    tick(40);
    rd_only(AYB_REG_INT_STATUS);
    rd_only(beam_addr(0, AYB_BEAM_STATUS));
    if (round < 2) begin
      adapt_wait_solve();
    end else begin
      adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE", 200);
      rd_only(AYB_REG_SOLVE_STATUS);
      rd_only(AYB_REG_SOLVE_CYCLES);
    end
    tick(64);
    adapt_read_bank(0, 1'b1);
    if (round < 2) adapt_read_bank(0, 1'b0);
    rd_only(AYB_REG_INT_STATUS);
  end
  tick(100);
endtask

// CLEARING ADAPTIVE AROUND A BEAM'S LAST SHADOW WRITE
// One SINGLE window per round, with the clear taken one cycle before, in or
// one cycle after the cycle of the beam's own last shadow write. The shadow,
// the live bank, BEAM_STATUS and INT_STATUS are read back once the solve and
// every swap it may cause are over, and the other beam's swap is collected.
task automatic meet_clear_round(logic [1:0] adaptive, int beam, int last_write, int offset,
                                int swap_offset);
  logic [1:0] stay = adaptive & ~(2'b01 << beam);
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, adaptive[b]);
  wr(AYB_REG_SWAP_OFFSET, 32'(swap_offset));
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  meet_engine_start(1'b0);
  meet_write(meet_end_cycle(0, 0) + longint'(last_write + offset), beam_addr(beam, AYB_BEAM_CTRL),
             32'h1);
  measure($sformatf(
          "beams %b adaptive, swap offset %0d: beam %0d made manual %0d cycles after its last shadow write",
          adaptive,
          swap_offset,
          beam,
          offset
          ));
  tick(40);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(beam_addr(beam, AYB_BEAM_STATUS));
  adapt_wait_solve();
  tick(64);
  adapt_read_bank(beam, 1'b0);
  adapt_read_bank(beam, 1'b1);
  if (stay != 2'b00) adapt_collect(stay);
  rd_only(AYB_REG_INT_STATUS);
endtask

// Each beam solving alone. Beam 0 has a zero offset, so its swap is due on the
// beat in the cycle of its last write. Beam 1 has its swap sample's beat four
// cycles after its last write, so a clear one cycle after the write finds the
// swap pending.
task automatic test_adapt_clear_alone();
  int offsets[3] = '{-1, 0, 1};
  max_cycles = 220000;
  adapt_setup("adapt_i1", "main", 2'b00, 0);
  for (int n = 0; n < 3; n++) meet_clear_round(2'b01, 0, MEET_SOLVE_BEAM0, offsets[n], 0);
  for (int n = 0; n < 3; n++)
    meet_clear_round(2'b10, 1, MEET_SOLVE_BEAM1, offsets[n], 2 * (MEET_SOLVE_BEAM1 + 4));
  tick(100);
endtask

// Both beams taking part. Beam 0 is cleared around its own last write, which
// comes before beam 1's, with a zero offset. Beam 1 is cleared around the last
// write of the solve, with both swap samples' beats four cycles after it.
task automatic test_adapt_clear_both();
  int offsets[3] = '{-1, 0, 1};
  max_cycles = 220000;
  adapt_setup("adapt_i1", "main", 2'b00, 0);
  for (int n = 0; n < 3; n++) meet_clear_round(2'b11, 0, MEET_SOLVE_BEAM0, offsets[n], 0);
  for (int n = 0; n < 3; n++)
    meet_clear_round(2'b11, 1, MEET_SOLVE_BOTH, offsets[n], 2 * (MEET_SOLVE_BOTH + 4));
  tick(100);
endtask

// CLEARING ADAPTIVE AT THE BEAT OF AN AUTOMATIC SWAP
// The swap sample's beat comes six cycles after the last shadow write of the
// solve, so the solve has ended and only the swap is pending. The clear is
// taken one cycle before, in or one cycle after the cycle of that beat, and an
// odd offset puts the swap on lane 1 alone.
localparam int MEET_SWAP_AFTER = 6;  // swap sample's beat after the last write

task automatic meet_swap_clear_round(logic [1:0] adaptive, int beam, int last_write, bit odd,
                                     int offset);
  logic [1:0] stay = adaptive & ~(2'b01 << beam);
  int swap_delay = last_write + MEET_SWAP_AFTER;
  longint swap_beat;
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, adaptive[b]);
  wr(AYB_REG_SWAP_OFFSET, 32'(2 * swap_delay) | 32'(odd));
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  meet_engine_start(1'b0);
  swap_beat = meet_end_cycle(0, 0) + longint'(swap_delay);
  meet_write(swap_beat + longint'(offset), beam_addr(beam, AYB_BEAM_CTRL), 32'h1);
  measure($sformatf(
          "beams %b adaptive, swap offset %0d: beam %0d made manual %0d cycles after its swap beat",
          adaptive,
          2 * swap_delay + int'(odd),
          beam,
          offset
          ));
  tick(40);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(beam_addr(beam, AYB_BEAM_STATUS));
  adapt_wait_solve();
  tick(64);
  adapt_read_bank(beam, 1'b1);
  adapt_read_bank(beam, 1'b0);
  if (stay != 2'b00) adapt_collect(stay);
  rd_only(AYB_REG_INT_STATUS);
endtask

// Each beam alone, then both with the two swaps on one beat and either beam
// cleared. Every beam meets the clear with an even and an odd swap sample.
task automatic test_adapt_clear_swap();
  int offsets[3] = '{-1, 0, 1};
  max_cycles = 440000;
  adapt_setup("adapt_i1", "main", 2'b00, 0);
  for (int n = 0; n < 3; n++) meet_swap_clear_round(2'b01, 0, MEET_SOLVE_BEAM0, 1'b0, offsets[n]);
  for (int n = 0; n < 3; n++) meet_swap_clear_round(2'b10, 1, MEET_SOLVE_BEAM1, 1'b1, offsets[n]);
  for (int n = 0; n < 3; n++) meet_swap_clear_round(2'b11, 0, MEET_SOLVE_BOTH, 1'b1, offsets[n]);
  for (int n = 0; n < 3; n++) meet_swap_clear_round(2'b11, 1, MEET_SOLVE_BOTH, 1'b0, offsets[n]);
  tick(100);
endtask

// HOST WRITES TO A SHADOW THAT THE ENGINE WAS STILL WRITING
// Beam 1 leaves 16 cycles before the last write of a solve of both beams. The
// host rewrites its shadow at once, last words first, and swaps it by hand.
// A counter preset is then taken in the cycle of the beat that carries the
// automatic swap of beam 0.
task automatic test_adapt_meet_write();
  longint last;
  logic [31:0] ttd[2];
  max_cycles = 60000;
  adapt_setup("adapt_i1", "main", 2'b11, AYB_SWAP_OFFSET_MAX);
  meet_engine_start(1'b0);
  last = meet_end_cycle(0, 0) + MEET_SOLVE_BOTH;
  meet_write(last - 16, beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  wr(beam_addr(1, AYB_BEAM_SHADOW_SCALE), scale_for(19));
  for (int half = 0; half < 2; half++) begin
    ttd[half] = rng.bits32();
    wr(beam_addr(1, (half != 0) ? AYB_BEAM_SHADOW_TTD_HI : AYB_BEAM_SHADOW_TTD_LO), ttd[half]);
  end
  for (int i = AYB_NUM_DOF - 1; i >= 0; i--)
    wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'(4 * i)), random_weight(14));
  measure($sformatf(
          "shadow of beam 1 rewritten by cycle %0d, %0d cycles after the last write",
          apb_done_cycle,
          apb_done_cycle - last
          ));
  adapt_read_bank(1, 1'b0);
  swap_soon(1, 8);
  adapt_wait_solve();
  wr(AYB_REG_COUNTER_HI, 32'h0000_8000);
  meet_write(meet_end_cycle(0, 0) + AYB_SWAP_OFFSET_MAX / 2, AYB_REG_COUNTER_LO, 32'h0000_0100);
  adapt_collect(2'b01);
  rd_only(AYB_REG_COUNTER_LO);
  rd_only(AYB_REG_COUNTER_HI);
  adapt_read_bank(1, 1'b1);
  tick(100);
endtask

// COMMIT AND WINDOW START ONE ACCESS APART
// A commit taken with the engine idle, just before a SINGLE window, is used by
// that window's solve. A commit taken just after the start waits for the engine
// to become idle, and the next solve uses it.
task automatic test_adapt_meet_commit();
  max_cycles = 110000;
  adapt_setup("adapt_i3", "main", 2'b01, 0);

  adapt_config("k2", 0);
  adapt_commit(0);
  meet_engine_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_wait_commit(0);

  adapt_config("k3", 0);
  meet_engine_start(1'b0);
  adapt_commit(0);
  measure($sformatf(
          "commit taken %0d cycles after the window start", apb_done_cycle - 1 - meet_start));
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_wait_commit(0);

  meet_engine_start(1'b0);
  adapt_wait_solve();
  adapt_collect(2'b01);
  tick(100);
endtask

// ENGINE COMMANDS THAT MEET
// SINGLE in the same write as ABORT starts nothing, and SINGLE one access after
// it starts a window. SINGLE written again during that window and during its
// solve is ignored.
task automatic test_adapt_meet_engine();
  max_cycles = 60000;
  adapt_setup("adapt_i1", "main", 2'b01, 0);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT | 32'h1 << AYB_ENG_ABORT_BIT);
  meet_engine_start(1'b0);
  tick(5000);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  adapt_wait_window_end();
  tick(200);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  adapt_wait_solve();
  adapt_collect(2'b01);
  rd_only(AYB_REG_WIN_END_LO);
  tick(100);
endtask

// SETTINGS AT THE EDGES OF THEIR WINDOW-END CYCLES
// Before the engine runs, beam 1 is made adaptive one cycle before, in and one
// cycle after the beat of its armed swap. Then RUN at interval 270, with
// requests in and around the last cycle that counts for the window, which is
// the cycle after the end beat for ADAPTIVE and SWAP_OFFSET and 142 cycles
// after it for LOADING. Each LOADING and SWAP_OFFSET write carries a new value.
task automatic test_adapt_meet_take();
  int offsets[3] = '{-1, 0, 1};
  longint swap_beat;
  longint end_cycle;
  max_cycles = 125000;
  adapt_setup("adapt_i3", "main", 2'b01, 27000, AYB_WIN_INTERVAL_MIN);

  // arm cancel at the swap beat
  for (int n = 0; n < 3; n++) begin
    load_shadow(1, 14, 19, 1'b1);
    meet_ref_last_beat();
    swap_beat = cycle + 24;
    arm(1, meet_index_at(swap_beat));
    meet_write(swap_beat + offsets[n], beam_addr(1, AYB_BEAM_CTRL), 32'h3);
    measure($sformatf("beam 1 made adaptive %0d cycles after its armed swap beat", offsets[n]));
    tick(40);
    rd_only(beam_addr(1, AYB_BEAM_STATUS));
    rd_only(AYB_REG_INT_STATUS);
    adapt_mode(1, 1'b0);
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_BEAM1_ARM_CANCEL | 32'h1 << AYB_INT_BEAM1_SWAP);
  end

  meet_engine_start(1'b1);

  // beam 1 joins at c + 1, LOADING at c + 142 counts
  end_cycle = meet_end_cycle(0, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 1, beam_addr(1, AYB_BEAM_CTRL), 32'h3);
  meet_write(end_cycle + 142, AYB_REG_LOADING, 32'(2 * adapt_loading));
  adapt_wait_solve();
  adapt_collect(2'b11);

  // beam 1 cleared at c + 2 takes part and leaves, LOADING at c + 143 waits
  end_cycle = meet_end_cycle(1, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 2, beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  meet_write(end_cycle + 143, AYB_REG_LOADING, 32'(4 * adapt_loading));
  adapt_wait_solve();
  adapt_collect(2'b01);

  // SWAP_OFFSET at c + 2 waits, LOADING at c + 141 counts
  end_cycle = meet_end_cycle(2, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 2, AYB_REG_SWAP_OFFSET, 32'd28000);
  meet_write(end_cycle + 141, AYB_REG_LOADING, 32'(3 * adapt_loading));
  adapt_wait_solve();
  adapt_collect(2'b01);

  // beam 1 set at c + 2 takes no part
  end_cycle = meet_end_cycle(3, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 2, beam_addr(1, AYB_BEAM_CTRL), 32'h3);
  adapt_wait_solve();
  adapt_collect(2'b01);

  // SWAP_OFFSET at c + 3 waits, beam 1 cleared at c + 7 leaves
  end_cycle = meet_end_cycle(4, AYB_WIN_INTERVAL_MIN);
  meet_write(end_cycle + 3, AYB_REG_SWAP_OFFSET, 32'd26800);
  meet_write(end_cycle + 7, beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  adapt_wait_solve();
  adapt_collect(2'b01);
  rd_only(AYB_REG_INT_STATUS);
  adapt_stop();
  tick(100);
endtask

// SINGLE AND ABORT AT THE END OF A SOLVE
// One beam solves alone with a swap offset of 0, so its swap is late and falls
// on the beat in the cycle of the last shadow write, where the solve ends.
// SINGLE taken one cycle before that write is ignored, and one taken in it or
// one cycle after it starts the next window. An abort one cycle before it
// discards the solve, and one in it keeps the solve and discards the swap.
// The beam that solves alone is a parameter.
task automatic test_adapt_meet_done(int beam = 0);
  longint last;
  logic [1:0] beams = 2'b01 << beam;
  int last_write = beam == 0 ? MEET_SOLVE_BEAM0 : MEET_SOLVE_BEAM1;
  max_cycles = 170000;
  adapt_setup("adapt_i1", "main", beams, 0);
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  meet_engine_start(1'b0);

  // SINGLE one cycle early, then one access later
  last = meet_end_cycle(0, 0) + longint'(last_write);
  meet_write(last - 1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_write(last + 3, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_start = last + 3;
  adapt_wait_solve();
  adapt_collect(beams);

  // SINGLE in the cycle of the last write
  last = meet_end_cycle(0, 0) + longint'(last_write);
  meet_write(last, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_start = last;
  adapt_wait_solve();
  adapt_collect(beams);

  // SINGLE one cycle after the last write
  last = meet_end_cycle(0, 0) + longint'(last_write);
  meet_write(last + 1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  meet_start = last + 1;
  adapt_wait_solve();
  adapt_collect(beams);

  // abort one cycle before the last write of the next solve
  last = meet_end_cycle(0, 0) + longint'(last_write);
  meet_write(last - 1, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT);
  adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE", 200);
  tick(40);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  adapt_read_bank(beam, 1'b1);

  // abort in the cycle of the last write
  meet_engine_start(1'b0);
  last = meet_end_cycle(0, 0) + longint'(last_write);
  meet_write(last, AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_ABORT_BIT);
  adapt_wait_int(AYB_INT_ABORT_DONE, "ABORT_DONE", 200);
  tick(40);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  tick(64);
  adapt_read_bank(beam, 1'b1);
  adapt_read_bank(beam, 1'b0);
  tick(100);
endtask

// COMMIT BETWEEN A SOLVE END AND THE NEXT START BEAT
// At interval 478 the next window starts 595 cycles after the solve of beam 0
// ends, so that start beat is the configuration point of the next solve. A
// commit taken one cycle after the solve end waits for it while RUN is high,
// one taken at a start beat is used by that window, and one taken a cycle
// after a start beat waits for the engine to become idle. A pending write
// while each commit waits is refused.
task automatic test_adapt_meet_point();
  longint start_beat;
  max_cycles = 135000;
  adapt_setup("adapt_i3", "main", 2'b01, 0, MEET_POINT_INTERVAL);
  meet_engine_start(1'b1);
  adapt_config("k2", 0);

  // one cycle after the end of the first solve
  start_beat = meet_start + longint'(AYB_SNAP_PERIOD * MEET_POINT_INTERVAL);
  meet_write(meet_end_cycle(0, MEET_POINT_INTERVAL) + MEET_SOLVE_BEAM0 + 1, beam_addr(
             0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_write(start_beat - 20, beam_addr(0, AYB_BEAM_CFG_K), 32'h2);
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_wait_commit(0);
  adapt_config("k3", 0);

  // at the start beat of the third window
  start_beat = meet_start + longint'(AYB_SNAP_PERIOD * 2 * MEET_POINT_INTERVAL);
  meet_write(start_beat, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_wait_commit(0);
  adapt_config("k1", 0);

  // one cycle after the start beat of the fourth window
  start_beat = meet_start + longint'(AYB_SNAP_PERIOD * 3 * MEET_POINT_INTERVAL);
  meet_write(start_beat + 1, beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_write(start_beat + 1000, beam_addr(0, AYB_BEAM_CFG_K), 32'h1);
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_wait_solve();
  adapt_collect(2'b01);
  adapt_stop();
  adapt_wait_commit(0);
  rd_only(beam_addr(0, AYB_BEAM_CFG_K));
  tick(100);
endtask

// COMMIT AROUND A SOLVE END THAT IS THE CONFIGURATION POINT
// At interval 270 every window starts before the solve of the one before
// ends, so that solve end is the configuration point of the next solve. A
// commit taken one cycle before it or in it is used by the next solve, and
// one taken a cycle after it waits for the point after. The beam that solves
// alone is a parameter, and beam 1's solve ends two cycles later than beam 0's.
task automatic test_adapt_meet_solve_end(int beam = 0);
  longint done;
  logic [1:0] beams = 2'b01 << beam;
  int last_write = beam == 0 ? MEET_SOLVE_BEAM0 : MEET_SOLVE_BEAM1;
  max_cycles = 95000;
  adapt_setup("adapt_i3", "main", beams, 0, AYB_WIN_INTERVAL_MIN);
  meet_engine_start(1'b1);
  adapt_config("k2", beam);

  // one cycle before the first solve ends
  done = meet_end_cycle(0, AYB_WIN_INTERVAL_MIN) + longint'(last_write);
  meet_write(done - 1, beam_addr(beam, AYB_BEAM_CFG_COMMIT), 32'h1);
  adapt_wait_solve();
  adapt_collect(beams);
  adapt_wait_commit(beam);
  adapt_config("k3", beam);

  // in the cycle in which the second solve ends
  done = meet_end_cycle(1, AYB_WIN_INTERVAL_MIN) + longint'(last_write);
  meet_write(done, beam_addr(beam, AYB_BEAM_CFG_COMMIT), 32'h1);
  adapt_wait_solve();
  adapt_collect(beams);
  adapt_wait_commit(beam);
  adapt_config("k1", beam);

  // one cycle after the third solve ends
  done = meet_end_cycle(2, AYB_WIN_INTERVAL_MIN) + longint'(last_write);
  meet_write(done + 1, beam_addr(beam, AYB_BEAM_CFG_COMMIT), 32'h1);
  meet_write(done + 1000, beam_addr(beam, AYB_BEAM_CFG_K), 32'h1);
  adapt_wait_solve();
  adapt_collect(beams);
  adapt_wait_solve();
  adapt_collect(beams);
  adapt_stop();
  adapt_wait_commit(beam);
  rd_only(beam_addr(beam, AYB_BEAM_CFG_K));
  tick(100);
endtask
