// Top-level testbench: lane, plant and APB host models around ayb_top, port log.
module ayb_tb;
  import ayb_tb_pkg::*;

  `include "ayb_params.vh"
  `include "ayb_regmap.vh"

  localparam int HALF_PERIOD = 1389;  // 360 MHz
  localparam int APB_WAIT_LIMIT = 1000;
  localparam int DRAIN_CYCLES = 40;

  // DATA SOURCES
  localparam int SRC_ZERO = 0;
  localparam int SRC_RANDOM = 1;
  localparam int SRC_PLANT = 2;
  localparam int SRC_FILE = 3;

  // DUT PORTS
  logic          clk = 1'b0;
  logic          rst_n;
  logic [  15:0] elem_valid;
  logic [1023:0] elem_data;
  wire           beam0_tvalid;
  wire  [  63:0] beam0_tdata;
  wire  [   3:0] beam0_tuser;
  wire           beam1_tvalid;
  wire  [  63:0] beam1_tdata;
  wire  [   3:0] beam1_tuser;
  logic          psel;
  logic          penable;
  logic          pwrite;
  logic [  15:0] paddr;
  logic [  31:0] pwdata;
  logic [   3:0] pstrb;
  logic [   2:0] pprot;
  wire  [  31:0] prdata;
  wire           pready;
  wire           pslverr;
  wire           irq;

  ayb_top u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .elem_valid  (elem_valid),
      .elem_data   (elem_data),
      .beam0_tvalid(beam0_tvalid),
      .beam0_tdata (beam0_tdata),
      .beam0_tuser (beam0_tuser),
      .beam1_tvalid(beam1_tvalid),
      .beam1_tdata (beam1_tdata),
      .beam1_tuser (beam1_tuser),
      .psel        (psel),
      .penable     (penable),
      .pwrite      (pwrite),
      .paddr       (paddr),
      .pwdata      (pwdata),
      .pstrb       (pstrb),
      .pprot       (pprot),
      .prdata      (prdata),
      .pready      (pready),
      .pslverr     (pslverr),
      .irq         (irq)
  );

  // CLOCK AND CYCLE COUNT
  // Inputs change just after a rising edge and every port is logged at the
  // falling edge, so a logged value is the one sampled at the next rising edge.
  longint cycle = 0;
  longint max_cycles = 400000;

  always #HALF_PERIOD clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // TEST STATE
  string test_name;
  int seed;
  int log_fd;
  int errors = 0;
  ayb_rng rng;  // test decisions
  ayb_rng data_rng;  // lane data and gaps
  ayb_rng read_rng;  // PWDATA of reads
  ayb_plant plant;
  ayb_frontend frontend;

  // LANE DRIVER
  bit stream_on = 1'b0;
  int source_kind = SRC_RANDOM;
  int gap_permille = 0;
  int mismatch_permille = 0;
  int random_bits = 16;  // magnitude of random samples
  longint plant_time = 0;

  always @(posedge clk) begin
    logic [  15:0] valid;
    logic [1023:0] data;
    valid = 16'h0;
    data  = '0;
    if (stream_on) begin
      if (data_rng.chance(gap_permille)) begin
        valid = 16'h0;
        data  = random_beat();
      end else if (data_rng.chance(mismatch_permille)) begin
        valid = 16'(data_rng.range(1, 16'hFFFE));
        data  = random_beat();
      end else begin
        valid = 16'hFFFF;
        data  = source_beat();
      end
    end
    elem_valid <= valid;
    elem_data  <= data;
  end

  function automatic logic [1023:0] random_beat();
    logic [1023:0] data;
    for (int word = 0; word < 32; word++) data[32*word+:32] = data_rng.bits32();
    return data;
  endfunction

  function automatic logic [15:0] random_sample();
    int magnitude = 1 << (random_bits - 1);
    return 16'(data_rng.range(-magnitude, magnitude - 1));
  endfunction

  function automatic logic [1023:0] source_beat();
    logic [1023:0] data;
    data = '0;
    for (int e = 0; e < AYB_NUM_ELEM; e++) begin
      for (int lane = 0; lane < 2; lane++) begin
        case (source_kind)
          SRC_RANDOM: data[64*e+32*lane+:32] = {random_sample(), random_sample()};
          SRC_PLANT:  data[64*e+32*lane+:32] = frontend.lane_sample(e, plant_time + longint'(lane));
          SRC_FILE: data[64*e+32*lane+:32] = adapt_file_sample(e, plant_time + longint'(lane));
          default:    data[64*e+32*lane+:32] = 32'h0;
        endcase
      end
    end
    plant_time += 2;
    return data;
  endfunction

  // STIMULUS BOOKKEEPING
  // The testbench mirrors the sample index only to time its own requests.
  // Expected values come from the model.
  logic [2:0] rst_history = 3'b000;
  bit in_reset;
  longint unsigned tb_count = 0;  // index of the next valid sample
  longint unsigned tb_count_hold = 0;
  longint unsigned last_index = 0;  // lane 0 index of the last valid beat
  longint last_beat_cycle = 0;
  event beat_seen;

  always @(negedge clk) begin
    rst_history = {rst_history[1:0], rst_n};
    in_reset = (rst_history != 3'b111);
    if (in_reset) begin
      tb_count = 0;
      tb_count_hold = 0;
    end else begin
      if (psel && penable && pready && pwrite && !pslverr && pprot[0]) begin
        if (paddr[15:2] == AYB_REG_COUNTER_HI[15:2]) tb_count_hold = 64'(pwdata[15:0]);
        if (paddr[15:2] == AYB_REG_COUNTER_LO[15:2] && pstrb == 4'hF)
          tb_count = {16'h0, tb_count_hold[15:0], pwdata};
      end
      if (elem_valid == 16'hFFFF) begin
        last_index = tb_count;
        last_beat_cycle = cycle;
        tb_count = (tb_count + 2) & 64'hFFFF_FFFF_FFFF;
        ->beat_seen;
      end
    end
  end

  // FORCED ENGINE HOLD
  // The weight bank's hold on the engine's write port is forced from here,
  // because no port sequence raises it while a beam that takes part is
  // written. Only the selected bits are forced, just after the rising edge as
  // the inputs change. A net that the simulator merges with a flop keeps a
  // released value until the flop's next clock, so the hold is handed back
  // low for the first half of the cycle after the forced ones and released
  // at the falling edge.
  longint hold_first = 0;  // first cycle of the forced hold
  int hold_length = 0;
  logic [1:0] hold_beams = 2'b00;
  bit hold_on = 1'b0;

  always @(posedge clk) begin
    #1;
    hold_on = hold_length > 0 && cycle >= hold_first && cycle < hold_first + longint'(hold_length);
    if (hold_on) begin
      if (hold_beams[0]) force u_dut.wb_sol_hold[0] = 1'b1;
      if (hold_beams[1]) force u_dut.wb_sol_hold[1] = 1'b1;
    end else if (hold_length > 0 && cycle == hold_first + longint'(hold_length)) begin
      if (hold_beams[0]) force u_dut.wb_sol_hold[0] = 1'b0;
      if (hold_beams[1]) force u_dut.wb_sol_hold[1] = 1'b0;
      @(negedge clk);
      release u_dut.wb_sol_hold[0];
      release u_dut.wb_sol_hold[1];
    end
  end

  // PORT LOG
  // The first record is forced by a flag, because --x-assign unique would
  // replace an X start value of last_rst with a random one.
  bit     rst_logged = 1'b0;
  logic   last_rst;
  longint setup_cycle = 0;
  longint apb_done_cycle = 0;

  always @(negedge clk) begin
    if (log_fd != 0) begin
      if (!rst_logged || rst_n !== last_rst) $fdisplay(log_fd, "S %0d %0d", cycle, rst_n);
      rst_logged = 1'b1;
      last_rst   = rst_n;
      if (elem_valid != 16'h0) $fdisplay(log_fd, "L %0d %04h %0256h", cycle, elem_valid, elem_data);
      if (psel && !penable) setup_cycle = cycle;
      if (psel && penable && pready)
        $fdisplay(
            log_fd,
            "A %0d %0d %s %04h %08h %01h %01h %0d %08h %0d",
            cycle,
            setup_cycle,
            pwrite ? "W" : "R",
            paddr,
            pwrite ? pwdata : 32'h0,
            pstrb,
            pprot,
            pslverr,
            pwrite ? 32'h0 : prdata,
            irq
        );
      if (beam0_tvalid) $fdisplay(log_fd, "O %0d 0 %016h %01h", cycle, beam0_tdata, beam0_tuser);
      if (beam1_tvalid) $fdisplay(log_fd, "O %0d 1 %016h %01h", cycle, beam1_tdata, beam1_tuser);
      if (hold_on && hold_beams != 2'b00) $fdisplay(log_fd, "H %0d %0d", cycle, hold_beams);
    end
  end

  function automatic void fail(string message);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, message);
    if (log_fd != 0) $fdisplay(log_fd, "X cycle %0d: %s", cycle, message);
  endfunction

  function automatic void measure(string message);
    $display("measured %s", message);
    if (log_fd != 0) $fdisplay(log_fd, "M %s", message);
  endfunction

  task automatic finish_run();
    if (log_fd != 0) begin
      $fdisplay(log_fd, "E %0d", cycle);
      $fclose(log_fd);
      log_fd = 0;
    end
    $display("%s seed %0d finished after %0d cycles, %0d testbench errors", test_name, seed, cycle,
             errors);
    if (errors != 0) $fatal(1, "testbench errors");
    $finish;
  endtask

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > max_cycles) begin
      fail($sformatf("watchdog: test still running after %0d cycles", max_cycles));
      finish_run();
    end
  end

  // STATE SHARED WITH THE TESTS
  localparam int ADAPT_MAX_BEATS = 65536;

  logic [1023:0] adapt_stim[ADAPT_MAX_BEATS];
  int adapt_beats = 0;
  longint unsigned reg_beats = 0;  // valid beats since the last reset

  always @(beat_seen) reg_beats++;

  always @(negedge clk) if (in_reset) reg_beats = 0;

  function automatic logic [31:0] adapt_file_sample(int element, longint n);
    longint beat;
    if (adapt_beats == 0) return 32'h0;
    beat = (n / 2) % longint'(adapt_beats);
    return adapt_stim[int'(beat)][64*element+32*int'(n%2)+:32];
  endfunction

  // HOST AND TESTS
  // The tests are class methods because Verilator compiles every method to a
  // function of its own, while module tasks are inlined into one coroutine that
  // is too large to compile with optimization.
  class ayb_tb_host;

    // APB4 HOST
    // Every call starts at a rising edge with a setup phase in that cycle. The
    // request is driven a moment after the edge, because several nonblocking
    // writes to one signal in one time step commit in no reliable order here.
    // A read drives a new random PWDATA in every cycle of its transfer, which
    // APB4 allows, from a generator of its own so that no other stimulus moves.
    localparam int DRIVE_DELAY = 10;

    function automatic logic [31:0] read_pwdata();
      return read_rng.bits32();
    endfunction

    // the next cycle of a transfer, a moment after its rising edge
    task automatic next_cycle(bit write);
      @(posedge clk);
      #(DRIVE_DELAY);
      if (!write) pwdata = read_pwdata();
    endtask

    task automatic apb_idle();
      psel = 1'b0;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = 16'h0;
      pwdata = 32'h0;
      pstrb = 4'h0;
      pprot = 3'h0;
    endtask

    task automatic apb_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            input logic [3:0] strb, input logic [2:0] prot,
                            output logic [31:0] rdata, output bit err, output bit done);
      int waits = 0;
      rdata = 32'h0;
      err   = 1'b0;
      done  = 1'b0;
      #(DRIVE_DELAY);
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = write ? wdata : read_pwdata();
      pstrb = write ? strb : 4'h0;
      pprot = prot;
      next_cycle(write);
      penable = 1'b1;
      forever begin
        @(negedge clk);
        if (!rst_n) break;
        if (pready) begin
          apb_done_cycle = cycle;
          rdata = prdata;
          err = pslverr;
          done = 1'b1;
          break;
        end
        waits++;
        if (waits > APB_WAIT_LIMIT) begin
          fail($sformatf("APB access to 0x%04h without PREADY for %0d cycles", addr, waits));
          finish_run();
        end
        next_cycle(write);
      end
      @(posedge clk);
      #(DRIVE_DELAY);
      apb_idle();
    endtask

    task automatic wr(input logic [15:0] addr, input logic [31:0] data,
                      input logic [3:0] strb = 4'hF, input logic [2:0] prot = 3'b001);
      logic [31:0] rdata;
      bit err, done;
      apb_xfer(1'b1, addr, data, strb, prot, rdata, err, done);
    endtask

    task automatic wr_status(input logic [15:0] addr, input logic [31:0] data, output bit err);
      logic [31:0] rdata;
      bit done;
      apb_xfer(1'b1, addr, data, 4'hF, 3'b001, rdata, err, done);
    endtask

    task automatic rd(input logic [15:0] addr, output logic [31:0] data,
                      input logic [2:0] prot = 3'b001);
      bit err, done;
      apb_xfer(1'b0, addr, 32'h0, 4'h0, prot, data, err, done);
    endtask

    task automatic rd_only(input logic [15:0] addr, input logic [2:0] prot = 3'b001);
      logic [31:0] data;
      rd(addr, data, prot);
    endtask

    function automatic logic [15:0] beam_addr(int beam, logic [15:0] offset);
      return AYB_REG_BEAM_BASE * 16'(beam + 1) + offset;
    endfunction

    function automatic logic [15:0] elem_addr(int element, logic [15:0] offset);
      return AYB_REG_ELEM_BASE + AYB_ELEM_STRIDE * 16'(element) + offset;
    endfunction

    task automatic tick(int count);
      repeat (count) @(posedge clk);
    endtask

    // wait until the beat carrying sample index, then return at the next rising edge
    task automatic wait_index(longint unsigned index);
      forever begin
        @(beat_seen);
        if (((last_index + 1 - index) & 64'hFFFF_FFFF_FFFF) < 64'h8000_0000_0000) break;
      end
      @(posedge clk);
    endtask

    // Return at the rising edge that starts the cycle of the beat carrying the
    // index. Only exact while the stream has no gaps.
    task automatic wait_index_before(longint unsigned index);
      forever begin
        @(beat_seen);
        if (((tb_count + 1 - index) & 64'hFFFF_FFFF_FFFF) < 64'h8000_0000_0000) break;
      end
      @(posedge clk);
    endtask

    // RESET
    task automatic apply_reset(int low_cycles);
      #(HALF_PERIOD / 3);
      rst_n = 1'b0;
      tick(low_cycles);
      rst_n <= 1'b1;
    endtask

    // SETTINGS
    task automatic arm(int beam, longint unsigned index);
      wr(beam_addr(beam, AYB_BEAM_ARM_HI), 32'(index >> 32) & 32'hFFFF);
      wr(beam_addr(beam, AYB_BEAM_ARM_LO), 32'(index));
    endtask

    task automatic enable_beam(int beam, bit enable);
      wr(beam_addr(beam, AYB_BEAM_CTRL), {31'h0, enable});
    endtask

    // swap a manual beam a few beats from now and wait until it has happened
    task automatic swap_soon(int beam, int beats_ahead = 6);
      longint unsigned index = tb_count + 2 * beats_ahead;
      arm(beam, index);
      wait_index(index);
    endtask

    function automatic logic [31:0] random_weight(int bits);
      int magnitude = 1 << (bits - 1);
      return {16'(rng.range(-magnitude, magnitude - 1)), 16'(rng.range(-magnitude, magnitude - 1))};
    endfunction

    // exponent and shift giving a final shift near the requested one
    function automatic logic [31:0] scale_for(int final_shift);
      int exponent, shift;
      if (final_shift < 0) begin
        exponent = (final_shift < -31) ? 31 : rng.range(-final_shift, 31);
        shift = (final_shift < -31) ? 0 : final_shift + exponent;
      end else if (final_shift > 63) begin
        shift = 63;
        exponent = (final_shift > 95) ? -32 : 63 - final_shift;
      end else begin
        exponent = rng.range(-32, 31);
        shift = final_shift + exponent;
        if (shift < 0 || shift > 63) begin
          exponent = 0;
          shift = final_shift;
        end
      end
      return {18'h0, 6'(shift), 2'b00, 6'(exponent)};
    endfunction

    task automatic load_shadow(int beam, int weight_bits, int final_shift, bit random_ttd,
                               int max_ttd = 15);
      logic [31:0] ttd[2];
      for (int i = 0; i < AYB_NUM_DOF; i++)
        wr(beam_addr(beam, AYB_BEAM_SHADOW_W + 16'(4 * i)), random_weight(weight_bits));
      wr(beam_addr(beam, AYB_BEAM_SHADOW_SCALE), scale_for(final_shift));
      for (int half = 0; half < 2; half++) begin
        ttd[half] = 32'h0;
        for (int e = 0; e < 8; e++) if (random_ttd) ttd[half][4*e+:4] = 4'(rng.range(0, max_ttd));
        wr(beam_addr(beam, (half != 0) ? AYB_BEAM_SHADOW_TTD_HI : AYB_BEAM_SHADOW_TTD_LO),
           ttd[half]);
      end
    endtask

    task automatic random_ingest(int max_align);
      for (int e = 0; e < AYB_NUM_ELEM; e++) begin
        real magnitude = 0.3 + 1.65 * rng.uniform();
        real angle = TWO_PI * rng.uniform();
        int  cal_i = $rtoi(16384.0 * magnitude * $cos(angle));
        int  cal_q = $rtoi(16384.0 * magnitude * $sin(angle));
        wr(elem_addr(e, AYB_ELEM_CAL), {16'(cal_q), 16'(cal_i)});
        wr(elem_addr(e, AYB_ELEM_ALIGN), 32'(rng.range(0, max_align)));
      end
    endtask

    task automatic plant_scene(int sources, real spacing, real amplitude, real noise);
      plant.num_tones = 0;
      for (int s = 0; s < sources; s++)
        plant.add_source(2.0 * rng.uniform() - 1.0, 2.0 * rng.uniform() - 1.0, spacing, amplitude,
                         6, 0.7);
      plant.noise_sigma = noise;
    endtask

  endclass

  class ayb_tb_tests extends ayb_tb_host;
    `include "ayb_tb_tests.svh"
    `include "ayb_tb_adaptive.svh"
    `include "ayb_tb_regs.svh"
    `include "ayb_tb_directed.svh"
    `include "ayb_tb_meet.svh"
    `include "ayb_tb_meet_end.svh"
    `include "ayb_tb_gap.svh"
    `include "ayb_tb_control.svh"
    `include "ayb_tb_commit.svh"
    `include "ayb_tb_edges.svh"
    `include "ayb_tb_interval.svh"
    `include "ayb_tb_hold.svh"
    `include "ayb_tb_constraint.svh"
    `include "ayb_tb_abort_commit.svh"
  endclass

  // MAIN
  ayb_tb_tests tests;

  initial begin
    tests = new;
    tests.apb_idle();
    elem_valid = 16'h0;
    elem_data = '0;
    // Assert reset with an edge before the first clock, so that every flop with
    // an asynchronous reset leaves its random power-up value at once.
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    log_fd = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "none";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($value$plusargs("MAX_CYCLES=%d", max_cycles));
    begin
      string path;
      if (!$value$plusargs("LOG=%s", path)) path = "ayb_tb.log";
      log_fd = $fopen(path, "w");
      if (log_fd == 0) $fatal(1, "cannot open log %s", path);
    end
    $fdisplay(log_fd, "T %s %0d", test_name, seed);
    rng = new(longint'(seed));
    data_rng = new(longint'(seed) + 64'd1000003);
    read_rng = new(longint'(seed) + 64'd2000003);
    plant = new(data_rng);
    frontend = new(plant);

    tests.tick(4);
    rst_n <= 1'b1;
    tests.tick(3);
    tests.run_test(test_name);
    stream_on = 1'b0;
    tests.tick(DRAIN_CYCLES);
    finish_run();
  end

endmodule
