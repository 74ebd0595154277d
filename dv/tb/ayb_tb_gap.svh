// CLEARING ADAPTIVE WHILE AN AUTOMATIC SWAP WAITS BEHIND A GAP
// RUN at interval 270 gives one round per window. The only gaps are the ones
// placed here, so every window-end beat follows from the start request and the
// gap cycles before it. In each round the lanes go quiet for a few cycles
// around the beat that would have carried the swap, and ADAPTIVE is cleared in
// a gap cycle or around the first valid beat behind the gap. BEAM_STATUS is
// read at exact cycles before and after the clear, and the banks, INT_STATUS
// and the other beam's swap are read back before the next window ends.

localparam int GAP_LENGTH = 3;  // gap cycles before an on-time swap beat
localparam int GAP_LATE_BEFORE = 1;  // gap cycles before the last shadow write
localparam int GAP_LATE_LENGTH = 4;
localparam int GAP_SWAP_AFTER = 6;  // swap sample's beat after the last write, without the gap
localparam int GAP_NO_CLEAR = 1000;  // round offset that clears nothing

int gap_window = 0;  // windows since the start request
longint gap_cycles = 0;  // gap cycles since the start request

// no valid beat on the lanes in cycles first to first + length - 1
task automatic gap_lanes(longint first, int length);
  meet_before(first);
  stream_on = 1'b0;
  repeat (length) @(posedge clk);
  #1 stream_on = 1'b1;
endtask

// read taken in cycle taken, as meet_write
task automatic gap_read(longint taken, logic [15:0] addr);
  meet_before(taken);
  rd_only(addr);
endtask

// BEAM_STATUS in every third cycle from first, back to back
task automatic gap_status_reads(int beam, longint first, int count);
  gap_read(first, beam_addr(beam, AYB_BEAM_STATUS));
  for (int n = 1; n < count; n++) rd_only(beam_addr(beam, AYB_BEAM_STATUS));
endtask

// Clear of beam taken at behind + offset, where behind is the first valid beat
// behind the gap. With GAP_NO_CLEAR the beam stays adaptive, and INT_STATUS and
// then BEAM_STATUS are read around the swap beat instead, from behind + probe.
task automatic gap_clear_round(logic [1:0] adaptive, int beam, int swap_offset, int gap_first,
                               int gap_length, int offset, int probe = -1);
  logic [1:0] stay = adaptive & ~(2'b01 << beam);
  longint end_cycle, behind, taken;
  for (int b = 0; b < AYB_NUM_BEAM; b++) adapt_mode(b, adaptive[b]);
  wr(AYB_REG_SWAP_OFFSET, 32'(swap_offset));
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  end_cycle = meet_end_cycle(gap_window, AYB_WIN_INTERVAL_MIN) + gap_cycles;
  behind = end_cycle + longint'(gap_first) + longint'(gap_length);
  taken = behind + longint'(offset);
  fork
    gap_lanes(end_cycle + longint'(gap_first), gap_length);
    if (offset == GAP_NO_CLEAR) begin
      gap_read(behind + longint'(probe) - 4, AYB_REG_INT_STATUS);
      gap_status_reads(beam, behind + longint'(probe), 5);
    end else begin
      gap_read(taken - 4, beam_addr(beam, AYB_BEAM_STATUS));
      meet_write(taken, beam_addr(beam, AYB_BEAM_CTRL), 32'h1);
      for (int n = 0; n < 3; n++) rd_only(beam_addr(beam, AYB_BEAM_STATUS));
      rd_only(AYB_REG_INT_STATUS);
    end
  join
  gap_window++;
  gap_cycles += longint'(gap_length);
  measure($sformatf(
          "beams %b adaptive, swap offset %0d, gap %0d to %0d cycles after the end beat: beam %0d %s",
          adaptive,
          swap_offset,
          gap_first,
          gap_first + gap_length - 1,
          beam,
          offset == GAP_NO_CLEAR ? "stays adaptive" : $sformatf(
              "made manual %0d cycles after the first beat behind the gap", offset
          )
          ));
  tick(40);
  rd_only(AYB_REG_INT_STATUS);
  adapt_wait_solve();
  tick(64);
  adapt_read_bank(beam, 1'b1);
  adapt_read_bank(beam, 1'b0);
  if (offset == GAP_NO_CLEAR) rd_only(AYB_REG_INT_STATUS);
  else if (stay != 2'b00) adapt_collect(stay);
  rd_only(AYB_REG_INT_STATUS);
endtask

// ON-TIME SWAP BEHIND A GAP
// The gap starts in the cycle that would have carried the swap sample, so that
// sample comes with the first valid beat behind the gap. The clear is taken in
// the first gap cycle, in the last one, in the cycle of the swap beat and one
// cycle after it. Beam 0 alone has an even swap sample, and with both beams
// taking part beam 1 is cleared with both swaps due on lane 1 of that beat. A
// round without a clear reads INT_STATUS five cycles before the swap beat and
// BEAM_STATUS from one cycle before it to eleven after it.
task automatic gap_ontime_rounds(logic [1:0] adaptive, int beam, int last_write, bit odd);
  int offsets[4] = '{-GAP_LENGTH, -1, 0, 1};
  int delay = last_write + GAP_SWAP_AFTER;
  for (int n = 0; n < 4; n++)
    gap_clear_round(adaptive, beam, 2 * delay + int'(odd), delay, GAP_LENGTH, offsets[n]);
endtask

task automatic gap_start();
  adapt_setup("adapt_i1", "main", 2'b00, 0, AYB_WIN_INTERVAL_MIN);
  meet_engine_start(1'b1);
  gap_window = 0;
  gap_cycles = 0;
endtask

task automatic test_adapt_gap_clear();
  int delay = MEET_SOLVE_BEAM0 + GAP_SWAP_AFTER;
  max_cycles = 190000;
  gap_start();
  gap_clear_round(2'b01, 0, 2 * delay, delay, GAP_LENGTH, GAP_NO_CLEAR, -1);
  gap_ontime_rounds(2'b01, 0, MEET_SOLVE_BEAM0, 1'b0);
  gap_ontime_rounds(2'b11, 1, MEET_SOLVE_BOTH, 1'b1);
  adapt_stop();
  tick(100);
endtask

// LATE SWAP WHOSE LAST SHADOW WRITE FALLS IN A GAP
// With a zero swap offset the swap is late and due at the first valid beat in
// or after the cycle of the beam's last shadow write, which lies in the second
// cycle of the gap. The clear is taken in the cycle of that write, in the gap
// cycle after it, and one cycle before, in and one cycle after the first beat
// behind the gap. Beam 0 solves alone, then both beams with beam 1 cleared
// around the last write of the solve, after beam 0 has swapped late at its own
// last write. A round without a clear reads INT_STATUS four cycles before the
// swap beat and BEAM_STATUS from that beat to twelve cycles after it.
task automatic gap_late_rounds(logic [1:0] adaptive, int beam, int last_write);
  int offsets[5] = '{
      -GAP_LATE_LENGTH + GAP_LATE_BEFORE,
      -GAP_LATE_LENGTH + GAP_LATE_BEFORE + 1,
      -1,
      0,
      1
  };
  for (int n = 0; n < 5; n++)
    gap_clear_round(adaptive, beam, 0, last_write - GAP_LATE_BEFORE, GAP_LATE_LENGTH, offsets[n]);
endtask

task automatic test_adapt_gap_late();
  max_cycles = 230000;
  gap_start();
  gap_clear_round(2'b01, 0, 0, MEET_SOLVE_BEAM0 - GAP_LATE_BEFORE, GAP_LATE_LENGTH, GAP_NO_CLEAR,
                  0);
  gap_late_rounds(2'b01, 0, MEET_SOLVE_BEAM0);
  gap_late_rounds(2'b11, 1, MEET_SOLVE_BOTH);
  adapt_stop();
  tick(100);
endtask
