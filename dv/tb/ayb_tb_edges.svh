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
localparam int EDGE_PHASE_END = 13170;  // window-end beat to the end of the write phase, beam 0 alone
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
    meet_before(start + 12600);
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

task automatic run_edges_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_status_edges": test_adapt_status_edges();
    default: known = 1'b0;
  endcase
endtask
