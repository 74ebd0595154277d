// ENGINE HOLD ACROSS THE SHADOW WRITES
// RUN at interval 270 with both beams adaptive and K = 4. In each solve the
// weight bank's hold on the engine's write port is forced high for a few
// cycles at one point of the write phase, or next to it. The stream has no
// gaps, so every window-end beat follows from the start request. A hold of
// beam b over a cycle with a write of beam b on the port moves that write and
// the rest of the phase by one cycle, and a hold of the other beam moves
// nothing. Each round sets the swap offset of its solve and reads ENGINE_STATUS,
// SOLVE_CYCLES or INT_STATUS one cycle before or in the first cycle of their
// moved changes. Reads of one host come at least four cycles apart, so five
// rounds cover every edge. The checker takes the forced cycles from the log
// and gives the expected values.

localparam int HOLD_ROUNDS = 12;
localparam int HOLD_LAST_WRITE = 13743;  // window-end beat to beam 1's last write, both beams
localparam int HOLD_PHASE_TAIL = 3;  // last write to the end of the write phase
localparam int HOLD_BEAM0_LAST = 13677;  // window-end beat to beam 0's last write

// first held cycle after the window-end beat, beams, length
localparam int HOLD_OFFSET[HOLD_ROUNDS] = '{
    13613,
    13645,
    13677,
    13676,
    13676,
    13679,
    13712,
    13743,
    13613,
    13702,
    13678,
    13610
};
localparam logic [1:0] HOLD_BEAMS[HOLD_ROUNDS] = '{
    2'b01,
    2'b01,
    2'b01,
    2'b11,
    2'b10,
    2'b10,
    2'b10,
    2'b10,
    2'b10,
    2'b01,
    2'b01,
    2'b01
};
localparam int HOLD_LENGTH[HOLD_ROUNDS] = '{1, 7, 2, 7, 7, 2, 7, 1, 7, 2, 1, 7};
// Cycles by which the write phase moves, used only to place the reads
localparam int HOLD_MOVED[HOLD_ROUNDS] = '{1, 7, 2, 7, 4, 2, 7, 1, 0, 0, 0, 4};
// Swap targets on a beam's unmoved last write, which a moved write makes late,
// or 0, which puts every swap on its beam's last write
localparam int HOLD_SWAP[HOLD_ROUNDS] = '{
    2 * HOLD_BEAM0_LAST,
    0,
    2 * HOLD_BEAM0_LAST,
    0,
    2 * HOLD_LAST_WRITE,
    0,
    2 * HOLD_LAST_WRITE,
    2 * HOLD_LAST_WRITE,
    2 * HOLD_LAST_WRITE,
    2 * HOLD_LAST_WRITE,
    2 * HOLD_LAST_WRITE,
    0
};

task automatic test_adapt_hold_sweep();
  string what[HOLD_ROUNDS] = '{
      "beam 0's first word",
      "beam 0's word 32",
      "beam 0's scale and TTD",
      "both beams from beam 0's last weight",
      "beam 1 from beam 0's last weight into its own first words",
      "beam 1's first word",
      "beam 1's word 33",
      "beam 1's scale and TTD",
      "beam 1 over beam 0's first words",
      "beam 0 over beam 1's words",
      "beam 0 in the last cycle of its slot",
      "beam 0 from three cycles before the write phase"
  };
  longint end_beat;
  longint done;
  longint phase_end;
  max_cycles = 240000;
  adapt_setup("adapt_i3", "main", 2'b11, HOLD_SWAP[0], AYB_WIN_INTERVAL_MIN);
  meet_engine_start(1'b1);
  for (int n = 0; n < HOLD_ROUNDS; n++) begin
    end_beat = meet_end_cycle(n, AYB_WIN_INTERVAL_MIN);
    done = end_beat + HOLD_LAST_WRITE + HOLD_MOVED[n];
    phase_end = done + HOLD_PHASE_TAIL;
    hold_first = end_beat + HOLD_OFFSET[n];
    hold_length = HOLD_LENGTH[n];
    hold_beams = HOLD_BEAMS[n];
    measure($sformatf(
            "round %0d: %s, window-end beat in cycle %0d, beams 0b%02b held in c + %0d to c + %0d, phase moved by %0d, swap offset %0d",
            n,
            what[n],
            end_beat,
            HOLD_BEAMS[n],
            HOLD_OFFSET[n],
            HOLD_OFFSET[n] + HOLD_LENGTH[n] - 1,
            HOLD_MOVED[n],
            HOLD_SWAP[n]
            ));

    // end of the solve, write phase, SOLVE_CYCLES and SOLVE_DONE
    case (n % 5)
      0: begin
        gap_read(done - 1, AYB_REG_ENGINE_STATUS);
        gap_read(phase_end, AYB_REG_SOLVE_CYCLES);
      end
      1: begin
        gap_read(done, AYB_REG_ENGINE_STATUS);
        gap_read(phase_end + 1, AYB_REG_SOLVE_CYCLES);
      end
      2: begin
        gap_read(phase_end - 2, AYB_REG_ENGINE_STATUS);
        gap_read(phase_end + 2, AYB_REG_INT_STATUS);
      end
      3: begin
        gap_read(phase_end - 1, AYB_REG_ENGINE_STATUS);
        gap_read(phase_end + 3, AYB_REG_INT_STATUS);
      end
      default: begin
        gap_read(done, AYB_REG_ENGINE_STATUS);
        gap_read(phase_end + 1, AYB_REG_INT_STATUS);
      end
    endcase

    adapt_wait_solve();
    if (n + 1 < HOLD_ROUNDS) wr(AYB_REG_SWAP_OFFSET, 32'(HOLD_SWAP[n+1]));
    adapt_collect(2'b11);
  end
  adapt_stop();
  tick(100);
  rd_only(AYB_REG_INT_STATUS);
endtask

task automatic run_hold_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_hold_sweep": test_adapt_hold_sweep();
    default: known = 1'b0;
  endcase
endtask
