// REGISTER, INTERRUPT AND RESET TESTS

localparam int REG_WINDOW_BEATS = AYB_SNAP_PERIOD * (AYB_WIN_SNAPS - 1);  // start to end beat
localparam int REG_SOLVE_LIMIT = 14400;  // window end to new weights live
localparam int REG_SOLVE_CYCLES_BEAM0 = 13677;  // specified for beam 0 taking part alone
localparam int REG_SOLVE_CYCLES_NONE = 13618;  // specified for no beam taking part
localparam int REG_EVENT_DELAY = 24;  // port event to status bit
localparam int REG_ABORT_STOP = 8;  // abort to engine idle
localparam int REG_COMMIT_LIMIT = 260;  // idle commit request to effect
localparam int REG_READOUT_LAST = 403;  // window-end beat to the last read-out cycle
localparam int REG_LATE_FROM = 3;  // start beat to WINDOW_LATE read set
localparam int REG_POLL_GAP = 32;
localparam int REG_WAITS = 1;  // register write, register read, refused access
localparam int REG_READ_WAITS = 2;  // read of the weight bank or the configuration store
localparam int REG_RAM_WRITE_WAITS = 257;
localparam int REG_RAM_READ_WAITS = 511;
localparam logic [31:0] REG_INT_ALL = 32'h001F_FFFF;

int reg_checks = 0;
longint unsigned reg_end_index = 0;  // lane 0 index of the last window-end beat
longint reg_end_cycle = 0;

// EXPECTATIONS
function automatic void reg_expect(bit ok, string what);
  if (ok) reg_checks++;
  else fail(what);
endfunction

function automatic void reg_summary();
  measure($sformatf("%0d explicit checks passed", reg_checks));
endfunction

// ACCESS WITH RESPONSE AND WAIT STATES
task automatic reg_xfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                        input logic [3:0] strb, input logic [2:0] prot, output logic [31:0] rdata,
                        output bit err, output int waits);
  bit done;
  apb_xfer(write, addr, wdata, strb, prot, rdata, err, done);
  waits = done ? int'(apb_done_cycle - setup_cycle) - 1 : -1;
endtask

task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  bit err;
  int waits;
  reg_xfer(1'b0, addr, 32'h0, 4'h0, 3'b001, data, err, waits);
  reg_expect(!err, $sformatf("read 0x%04h refused", addr));
endtask

task automatic reg_write_expect(input logic [15:0] addr, input logic [31:0] data, input bit refused,
                                input string what);
  logic [31:0] rdata;
  bit err;
  int waits;
  reg_xfer(1'b1, addr, data, 4'hF, 3'b001, rdata, err, waits);
  reg_expect(
      err == refused, $sformatf(
      "%s: write 0x%04h = 0x%08h gave pslverr %0d, expected %0d", what, addr, data, err, refused));
endtask

task automatic reg_expect_int(int bit_index, bit value, string what);
  logic [31:0] data;
  reg_read(AYB_REG_INT_STATUS, data);
  reg_expect(data[bit_index] == value, $sformatf(
             "%s: INT_STATUS bit %0d is %0d, expected %0d (INT_STATUS 0x%08h)",
             what,
             bit_index,
             data[bit_index],
             value,
             data
             ));
endtask

// poll an INT_STATUS bit until it is set or the limit has passed
task automatic reg_poll_int(int bit_index, int limit, string what, output longint seen);
  logic [31:0] data;
  longint start = cycle;
  seen = -1;
  forever begin
    reg_read(AYB_REG_INT_STATUS, data);
    if (data[bit_index]) begin
      seen = apb_done_cycle;
      break;
    end
    if (cycle - start > limit) break;
    tick(REG_POLL_GAP);
  end
  reg_expect(seen >= 0, $sformatf(
             "%s: INT_STATUS bit %0d not set within %0d cycles", what, bit_index, limit));
endtask

task automatic reg_wait_commit(int beam, int limit, output longint polls);
  logic [31:0] data;
  longint start = cycle;
  polls = 0;
  do begin
    reg_read(beam_addr(beam, AYB_BEAM_STATUS), data);
    polls++;
  end while (data[AYB_BEAM_ST_COMMIT_BIT] && cycle - start <= limit);
  reg_expect(!data[AYB_BEAM_ST_COMMIT_BIT], $sformatf(
             "beam %0d COMMIT_BUSY still set %0d cycles after the wait began", beam, limit));
endtask

// MAP
function automatic bit reg_beam_offset_mapped(int offset);
  return offset <= 'h18 || (offset >= 'h20 && offset <= 'h28) || (offset >= 'h30 && offset <= 'h40)
      || (offset >= 'h50 && offset <= 'h5C) || (offset >= 'h100 && offset <= 'h7FC);
endfunction

function automatic bit reg_mapped(logic [15:0] addr);
  if (addr < 16'h0040) return 1'b1;
  if (addr >= AYB_REG_ELEM_BASE && addr < AYB_REG_ELEM_BASE + 16 * AYB_ELEM_STRIDE) return 1'b1;
  if (addr >= AYB_REG_BEAM_BASE && addr < 3 * AYB_REG_BEAM_BASE)
    return reg_beam_offset_mapped(int'(addr & 16'h0FFF));
  return 1'b0;
endfunction

// read every register, and every window word or a sample of them
task automatic reg_read_all(bit every_word);
  int step = every_word ? 1 : 7;
  for (int offset = 0; offset < 'h40; offset += 4) rd_only(16'(offset));
  for (int e = 0; e < AYB_NUM_ELEM; e++) begin
    rd_only(elem_addr(e, AYB_ELEM_CAL));
    rd_only(elem_addr(e, AYB_ELEM_ALIGN));
  end
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    for (int offset = 0; offset < 'h100; offset += 4)
    if (reg_beam_offset_mapped(offset)) rd_only(beam_addr(b, 16'(offset)));
    for (int i = 0; i < AYB_NUM_DOF; i += step) begin
      rd_only(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)));
      rd_only(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)));
      rd_only(beam_addr(b, AYB_BEAM_CFG_QW + 16'(4 * i)));
    end
    for (int i = 0; i < 4 * AYB_NUM_DOF; i += step)
    rd_only(beam_addr(b, AYB_BEAM_CFG_C + 16'(4 * i)));
  end
endtask

// give every writable register a value other than its reset value
task automatic reg_scramble();
  wr(AYB_REG_INT_ENABLE, rng.bits32());
  wr(AYB_REG_COUNTER_HI, rng.bits32());
  wr(AYB_REG_COUNTER_LO, rng.bits32() & 32'hFFFF_FFFE);
  wr(AYB_REG_WIN_INTERVAL, 32'(rng.range(270, 1023)));
  wr(AYB_REG_SWAP_OFFSET, 32'(rng.range(0, 28800)));
  wr(AYB_REG_LOADING, rng.bits32());
  for (int e = 0; e < AYB_NUM_ELEM; e++) begin
    wr(elem_addr(e, AYB_ELEM_CAL), rng.bits32());
    wr(elem_addr(e, AYB_ELEM_ALIGN), rng.bits32());
  end
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    wr(beam_addr(b, AYB_BEAM_ARM_HI), rng.bits32());
    wr(beam_addr(b, AYB_BEAM_CFG_K), 32'(rng.range(2, 4)));
    wr(beam_addr(b, AYB_BEAM_CFG_SCALE), rng.bits32());
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_LO), rng.bits32());
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_HI), rng.bits32());
    for (int j = 0; j < AYB_MAX_CONS; j++)
    wr(beam_addr(b, AYB_BEAM_CFG_F + 16'(4 * j)), rng.bits32());
    for (int i = 0; i < 8; i++) begin
      wr(beam_addr(b, AYB_BEAM_CFG_QW + 16'(28 * i)), rng.bits32());
      wr(beam_addr(b, AYB_BEAM_CFG_C + 16'(124 * i)), rng.bits32());
    end
    load_shadow(b, 16, rng.range(10, 30), 1'b1);
  end
endtask

// ENGINE HELPERS
// Beam configuration with one look-direction constraint, so a random-data
// window solves without a fault.
task automatic reg_engine_config(int beam, bit zero_constraint);
  longint polls;
  for (int i = 0; i < AYB_NUM_DOF; i++)
    wr(beam_addr(beam, AYB_BEAM_CFG_C + 16'(4 * i)),
       (i % AYB_NUM_TAP == 0 && !zero_constraint) ? 32'h0000_7FFF : 32'h0);
  wr(beam_addr(beam, AYB_BEAM_CFG_F), 32'h0000_4000);
  wr(beam_addr(beam, AYB_BEAM_CFG_K), 32'd1);
  wr(beam_addr(beam, AYB_BEAM_CFG_SCALE), {18'h0, 6'd15, 8'h0});
  wr(beam_addr(beam, AYB_BEAM_CFG_TTD_LO), 32'h3333_3333);
  wr(beam_addr(beam, AYB_BEAM_CFG_TTD_HI), 32'h3333_3333);
  reg_write_expect(beam_addr(beam, AYB_BEAM_CFG_COMMIT), 32'h1, 1'b0, "commit with equal TTD");
  reg_wait_commit(beam, REG_COMMIT_LIMIT + 100, polls);
endtask

// write SINGLE and return the beat count of the window's start beat
// The write is taken one cycle before it completes. The count assumes a beat in
// every cycle, which holds while these tests stream without gaps.
task automatic reg_single(output longint unsigned start);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  start = reg_beats - longint'(last_beat_cycle - (apb_done_cycle - 1));
endtask

task automatic reg_wait_beats(longint unsigned count);
  wait (reg_beats >= count);
  @(posedge clk);
endtask

task automatic reg_wait_window_end(longint unsigned start);
  wait (reg_beats >= start + REG_WINDOW_BEATS);
  reg_end_index = last_index;
  reg_end_cycle = last_beat_cycle;
  @(posedge clk);
endtask

task automatic reg_check_win_end(string what);
  logic [31:0] low, high;
  reg_read(AYB_REG_WIN_END_LO, low);
  reg_read(AYB_REG_WIN_END_HI, high);
  reg_expect({high[15:0], low} == reg_end_index[47:0], $sformatf(
             "%s: WIN_END 0x%04h_%08h, expected 0x%012h", what, high[15:0], low, reg_end_index));
endtask

task automatic reg_wait_cycle(longint target);
  while (cycle < target) @(posedge clk);
endtask

// live bank of a manual beam, as the testbench wrote it
logic [31:0] reg_live_w[2][AYB_NUM_DOF];
logic [31:0] reg_live_scale[2];
logic [31:0] reg_live_ttd[2][2];

task automatic reg_load_live(int beam);
  for (int i = 0; i < AYB_NUM_DOF; i++) begin
    reg_live_w[beam][i] = random_weight(16);
    wr(beam_addr(beam, AYB_BEAM_SHADOW_W + 16'(4 * i)), reg_live_w[beam][i]);
  end
  reg_live_scale[beam] = scale_for(18);
  wr(beam_addr(beam, AYB_BEAM_SHADOW_SCALE), reg_live_scale[beam]);
  for (int half = 0; half < 2; half++) begin
    reg_live_ttd[beam][half] = rng.bits32();
    wr(beam_addr(beam, half ? AYB_BEAM_SHADOW_TTD_HI : AYB_BEAM_SHADOW_TTD_LO),
       reg_live_ttd[beam][half]);
  end
  swap_soon(beam);
  tick(12);
endtask

task automatic reg_check_live(int beam, bit live_bank, string what);
  logic [31:0] data;
  int wrong = 0;
  for (int i = 0; i < AYB_NUM_DOF; i++) begin
    reg_read(beam_addr(beam, AYB_BEAM_LIVE_W + 16'(4 * i)), data);
    if (data != reg_live_w[beam][i]) wrong++;
  end
  reg_expect(wrong == 0, $sformatf("%s: %0d live weights of beam %0d changed", what, wrong, beam));
  reg_read(beam_addr(beam, AYB_BEAM_LIVE_SCALE), data);
  reg_expect(data == (reg_live_scale[beam] & 32'h3F3F), $sformatf(
             "%s: LIVE_SCALE 0x%08h, expected 0x%08h", what, data, reg_live_scale[beam] & 32'h3F3F
             ));
  for (int half = 0; half < 2; half++) begin
    reg_read(beam_addr(beam, half ? AYB_BEAM_LIVE_TTD_HI : AYB_BEAM_LIVE_TTD_LO), data);
    reg_expect(
        data == reg_live_ttd[beam][half], $sformatf(
        "%s: LIVE_TTD word %0d 0x%08h, expected 0x%08h", what, half, data, reg_live_ttd[beam][half]
        ));
  end
  reg_read(beam_addr(beam, AYB_BEAM_STATUS), data);
  reg_expect(data[AYB_BEAM_ST_LIVE_BIT] == live_bank, $sformatf(
             "%s: BEAM_STATUS.LIVE %0d, expected %0d", what, data[AYB_BEAM_ST_LIVE_BIT], live_bank
             ));
endtask

// beam 1 streams under the model, beam 0 is made adaptive with a known live bank
task automatic reg_engine_setup();
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  load_shadow(1, 14, 19, 1'b1);
  arm(1, 64'h0);
  enable_beam(1, 1'b1);
  stream_on = 1'b1;
  reg_load_live(0);
  reg_engine_config(0, 1'b0);
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h1 << AYB_BEAM_ADAPTIVE_BIT);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
endtask

// first cycles after an event: an access at once and a beat on the lanes
task automatic reg_first_access(string what);
  logic [31:0] data;
  longint event_cycle = apb_done_cycle;
  reg_read(AYB_REG_ID, data);
  reg_expect(data == AYB_ID_VALUE, $sformatf("%s: ID read 0x%08h", what, data));
  measure($sformatf(
          "%s: next access completes %0d cycles after it, beat on lanes %0d",
          what,
          apb_done_cycle - event_cycle,
          elem_valid == 16'hFFFF
          ));
endtask

// RESET VALUES, MAP AND READ-ONLY REGISTERS
task automatic test_regs_map();
  logic [15:0] read_only[$] = '{
      AYB_REG_ID,
      AYB_REG_VERSION,
      AYB_REG_ENGINE_STATUS,
      AYB_REG_WIN_END_LO,
      AYB_REG_WIN_END_HI,
      AYB_REG_SOLVE_STATUS,
      AYB_REG_SOLVE_CYCLES
  };
  logic [15:0] beam_read_only[$] = '{
      AYB_BEAM_STATUS,
      AYB_BEAM_LIVE_SCALE,
      AYB_BEAM_LIVE_TTD_LO,
      AYB_BEAM_LIVE_TTD_HI
  };
  logic [31:0] data;
  int unmapped = 0;

  // reset values of every word
  reg_read_all(1'b1);
  reg_read(AYB_REG_ID, data);
  reg_expect(data == 32'h4159_4246, $sformatf("ID 0x%08h", data));
  reg_read(AYB_REG_VERSION, data);
  reg_expect(data == 32'h0001_0000, $sformatf("VERSION 0x%08h", data));

  // unmapped words: all below 0x3000, a spread above
  for (int addr = 0; addr < 'h3000; addr += 4) begin
    if (!reg_mapped(16'(addr))) begin
      rd_only(16'(addr));
      wr(16'(addr), rng.bits32(), 4'(rng.range(0, 15)));
      unmapped++;
    end
  end
  for (int addr = 'h3000; addr < 'h10000; addr += 'h40) begin
    logic [15:0] word = 16'(addr + 4 * rng.range(0, 15));
    rd_only(word);
    wr(word, rng.bits32(), 4'(rng.range(0, 15)));
    unmapped++;
  end
  rd_only(16'hFFFC);
  wr(16'hFFFC, 32'hFFFF_FFFF, 4'h0);
  measure($sformatf("%0d unmapped words read and written", unmapped));

  // read-only registers refuse every strobe pattern
  foreach (read_only[n]) begin
    for (int strb = 0; strb < 16; strb++) wr(read_only[n], rng.bits32(), 4'(strb));
    rd_only(read_only[n]);
  end
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    foreach (beam_read_only[n]) begin
      for (int strb = 0; strb < 16; strb++)
      wr(beam_addr(b, beam_read_only[n]), rng.bits32(), 4'(strb));
      rd_only(beam_addr(b, beam_read_only[n]));
    end
    for (int i = 0; i < AYB_NUM_DOF; i++) begin
      wr(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)), rng.bits32(), (i % 2 != 0) ? 4'h0 : 4'hF);
      if (i % 5 == 0) wr(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)), rng.bits32(), 4'(i % 16));
      rd_only(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)));
    end
  end
  reg_read_all(1'b0);
  reg_summary();
endtask

// EVERY STROBE PATTERN ON EVERY WRITABLE REGISTER AND WINDOW
task automatic reg_strobe_sweep(logic [15:0] addr, logic [31:0] data_mask = 32'hFFFF_FFFF);
  for (int strb = 0; strb < 16; strb++) begin
    wr(addr, rng.bits32() & data_mask, 4'(strb));
    rd_only(addr);
  end
endtask

task automatic test_regs_strobe();
  longint polls;
  reg_strobe_sweep(AYB_REG_INT_ENABLE);
  reg_strobe_sweep(AYB_REG_COUNTER_HI);
  reg_strobe_sweep(AYB_REG_COUNTER_LO, 32'hFFFF_FFFE);
  reg_strobe_sweep(AYB_REG_COUNTER_LO);
  reg_strobe_sweep(AYB_REG_WIN_INTERVAL);
  reg_strobe_sweep(AYB_REG_SWAP_OFFSET);
  reg_strobe_sweep(AYB_REG_LOADING);
  reg_strobe_sweep(AYB_REG_INT_STATUS);
  reg_strobe_sweep(AYB_REG_ELEM_SAT);

  // ENGINE_CTRL only with patterns that cannot start or stop the engine
  for (int strb = 0; strb < 15; strb++) begin
    wr(AYB_REG_ENGINE_CTRL, 32'h7, 4'(strb));
    rd_only(AYB_REG_ENGINE_CTRL);
    rd_only(AYB_REG_ENGINE_STATUS);
  end
  for (int e = 0; e < AYB_NUM_ELEM; e++) begin
    reg_strobe_sweep(elem_addr(e, AYB_ELEM_CAL));
    reg_strobe_sweep(elem_addr(e, AYB_ELEM_ALIGN));
  end

  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_ARM_HI));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_ARM_LO));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_SHADOW_SCALE));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_SHADOW_TTD_LO));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_SHADOW_TTD_HI));
    for (int i = 0; i < AYB_NUM_DOF; i++)
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_K));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_SCALE));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_TTD_LO));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_TTD_HI));
    for (int j = 0; j < AYB_MAX_CONS; j++)
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_F + 16'(4 * j)));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_QW));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_QW + 16'hFC));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_C));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_C + 16'h2A4));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_C + 16'h3FC));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_COMMIT), 32'hFFFF_FFFE);
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CTRL));
    rd_only(beam_addr(b, AYB_BEAM_STATUS));
    wr(beam_addr(b, AYB_BEAM_CTRL), 32'h0);
  end

  // one commit per beam with a full strobe, then the strobes again on the new pending set
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_LO), 32'h7777_7777);
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_HI), 32'h7777_7777);
    wr(beam_addr(b, AYB_BEAM_CFG_COMMIT), 32'hFFFF_FFFF);
    reg_wait_commit(b, REG_COMMIT_LIMIT + 100, polls);
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_K));
    reg_strobe_sweep(beam_addr(b, AYB_BEAM_CFG_QW + 16'h40));
  end
  rd_only(AYB_REG_INT_STATUS);
  reg_read_all(1'b0);
  reg_summary();
endtask

// REFUSED WRITES
task automatic test_regs_refuse();
  logic [15:0] addresses[$];
  logic [31:0] data;
  logic [2:0] prot;
  bit err;
  int waits;
  int max_waits = 0;
  longint polls;

  // unprivileged writes on every block, with no wait state
  for (int offset = 0; offset < 'h40; offset += 4) addresses.push_back(16'(offset));
  for (int e = 0; e < AYB_NUM_ELEM; e++) begin
    addresses.push_back(elem_addr(e, AYB_ELEM_CAL));
    addresses.push_back(elem_addr(e, AYB_ELEM_ALIGN));
  end
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    for (int offset = 0; offset < 'h100; offset += 4)
    if (reg_beam_offset_mapped(offset)) addresses.push_back(beam_addr(b, 16'(offset)));
    for (int i = 0; i < AYB_NUM_DOF; i += 13) begin
      addresses.push_back(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)));
      addresses.push_back(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)));
      addresses.push_back(beam_addr(b, AYB_BEAM_CFG_QW + 16'(4 * i)));
      addresses.push_back(beam_addr(b, AYB_BEAM_CFG_C + 16'(16 * i)));
    end
  end
  addresses.push_back(16'h0044);
  addresses.push_back(16'h2800);
  foreach (addresses[n]) begin
    prot = 3'(2 * (n % 4));
    data = rng.bits32();
    // command registers get values that would act if accepted
    if (addresses[n] == AYB_REG_ENGINE_CTRL) data = 32'h2;
    if ((addresses[n] & 16'h0FFF) == AYB_BEAM_CFG_COMMIT && addresses[n] >= AYB_REG_BEAM_BASE)
      data = 32'h1;
    if (addresses[n] == AYB_REG_COUNTER_LO) data = data & 32'hFFFF_FFFE;
    reg_xfer(1'b1, addresses[n], data, (n % 3 == 0) ? 4'h0 : 4'hF, prot, data, err, waits);
    reg_expect(err, $sformatf("unprivileged write to 0x%04h accepted", addresses[n]));
    reg_expect(
        waits == REG_WAITS, $sformatf(
        "unprivileged write to 0x%04h took %0d wait states, not %0d", addresses[n], waits, REG_WAITS
        ));
  end
  foreach (addresses[n]) rd_only(addresses[n], 3'(rng.range(0, 7)));

  // out-of-range values, including values formed by byte merging
  wr(AYB_REG_WIN_INTERVAL, 32'd0);
  wr(AYB_REG_WIN_INTERVAL, 32'd269);
  wr(AYB_REG_WIN_INTERVAL, 32'hFFFF_FC00 | 32'd269);
  wr(AYB_REG_WIN_INTERVAL, 32'hFFFF_FC00 | 32'd270);
  rd_only(AYB_REG_WIN_INTERVAL);
  wr(AYB_REG_WIN_INTERVAL, 32'd1023);
  wr(AYB_REG_WIN_INTERVAL, 32'h0000_0000, 4'b0010);  // leaves 0x0FF
  wr(AYB_REG_WIN_INTERVAL, 32'h0000_0000, 4'b0001);  // leaves 0x300
  rd_only(AYB_REG_WIN_INTERVAL);
  wr(AYB_REG_WIN_INTERVAL, 32'h0000_0100, 4'b0010);  // leaves 0x100
  rd_only(AYB_REG_WIN_INTERVAL);
  wr(AYB_REG_SWAP_OFFSET, 32'd28801);
  wr(AYB_REG_SWAP_OFFSET, 32'h0000_7FFF);
  wr(AYB_REG_SWAP_OFFSET, 32'hFFFF_8000 | 32'd28800);
  rd_only(AYB_REG_SWAP_OFFSET);
  wr(AYB_REG_SWAP_OFFSET, 32'h0000_00FF, 4'b0001);  // leaves 0x70FF
  wr(AYB_REG_SWAP_OFFSET, 32'h0000_0000, 4'b0001);  // leaves 0x7000
  rd_only(AYB_REG_SWAP_OFFSET);
  wr(AYB_REG_SWAP_OFFSET, 32'h0000_8000, 4'b0010);  // leaves 0x0000
  rd_only(AYB_REG_SWAP_OFFSET);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    for (int value = 0; value < 8; value++) begin
      wr(beam_addr(b, AYB_BEAM_CFG_K), 32'hFFFF_FFF8 | 32'(value));
      rd_only(beam_addr(b, AYB_BEAM_CFG_K));
    end
    wr(beam_addr(b, AYB_BEAM_CFG_K), 32'h0000_0000, 4'b1110);
    rd_only(beam_addr(b, AYB_BEAM_CFG_K));
  end
  wr(AYB_REG_COUNTER_LO, 32'h0000_1000);
  wr(AYB_REG_COUNTER_LO, 32'h0000_0001);
  wr(AYB_REG_COUNTER_LO, 32'hFFFF_FFFF);
  rd_only(AYB_REG_COUNTER_LO);
  rd_only(AYB_REG_COUNTER_HI);

  // shadow writes and arms of an adaptive beam
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    load_shadow(b, 16, 20, 1'b1);
    wr(beam_addr(b, AYB_BEAM_CTRL), 32'h1 << AYB_BEAM_ADAPTIVE_BIT);
    for (int strb = 0; strb < 16; strb += 5) begin
      wr(beam_addr(b, AYB_BEAM_SHADOW_SCALE), rng.bits32(), 4'(strb));
      wr(beam_addr(b, AYB_BEAM_SHADOW_TTD_LO), rng.bits32(), 4'(strb));
      wr(beam_addr(b, AYB_BEAM_SHADOW_TTD_HI), rng.bits32(), 4'(strb));
    end
    for (int i = 0; i < AYB_NUM_DOF; i++)
    wr(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)), rng.bits32(), (i % 4 == 0) ? 4'h0 : 4'hF);
    wr(beam_addr(b, AYB_BEAM_ARM_HI), 32'h0);
    wr(beam_addr(b, AYB_BEAM_ARM_LO), 32'h100);
    wr(beam_addr(b, AYB_BEAM_ARM_LO), 32'h100, 4'h0);
    rd_only(beam_addr(b, AYB_BEAM_STATUS));
    rd_only(beam_addr(b, AYB_BEAM_ARM_LO));
    wr(beam_addr(b, AYB_BEAM_CTRL), 32'h0);
    for (int i = 0; i < AYB_NUM_DOF; i += 3) rd_only(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)));
    rd_only(beam_addr(b, AYB_BEAM_SHADOW_SCALE));
    rd_only(beam_addr(b, AYB_BEAM_SHADOW_TTD_LO));
    rd_only(beam_addr(b, AYB_BEAM_SHADOW_TTD_HI));
  end

  // commits with unequal TTD
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_LO), 32'h4444_4444);
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_HI), 32'h5444_4444);
    wr(beam_addr(b, AYB_BEAM_CFG_COMMIT), 32'h1);
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_HI), 32'h4444_4444);
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_LO), 32'h4444_4443);
    wr(beam_addr(b, AYB_BEAM_CFG_COMMIT), 32'h1);
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_LO), 32'h4444_4444);
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_HI), 32'h0000_0000, 4'b1000);
    wr(beam_addr(b, AYB_BEAM_CFG_COMMIT), 32'h1);
    rd_only(beam_addr(b, AYB_BEAM_STATUS));
  end

  // pending writes and a second commit while COMMIT_BUSY
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    wr(beam_addr(b, AYB_BEAM_CFG_TTD_HI), 32'h4444_4444);
    wr(beam_addr(b, AYB_BEAM_CFG_K), 32'd3);
    wr(beam_addr(b, AYB_BEAM_CFG_QW + 16'h20), 32'h1234_5678);
    reg_write_expect(beam_addr(b, AYB_BEAM_CFG_COMMIT), 32'h1, 1'b0, "commit with equal TTD");
    rd(beam_addr(b, AYB_BEAM_STATUS), data);
    reg_expect(data[AYB_BEAM_ST_COMMIT_BIT], "COMMIT_BUSY not set after an accepted commit");
    reg_write_expect(beam_addr(b, AYB_BEAM_CFG_COMMIT), 32'h1, 1'b1, "second commit while busy");
    reg_write_expect(beam_addr(b, AYB_BEAM_CFG_K), 32'd2, 1'b1, "CFG_K while busy");
    reg_write_expect(beam_addr(b, AYB_BEAM_CFG_SCALE), 32'h0000_0101, 1'b1, "CFG_SCALE while busy");
    reg_write_expect(beam_addr(b, AYB_BEAM_CFG_TTD_LO), 32'h1111_1111, 1'b1,
                     "CFG_TTD_LO while busy");
    reg_write_expect(beam_addr(b, AYB_BEAM_CFG_TTD_HI), 32'h1111_1111, 1'b1,
                     "CFG_TTD_HI while busy");
    reg_write_expect(beam_addr(b, AYB_BEAM_CFG_F + 16'h8), 32'h0000_1111, 1'b1, "CFG_F while busy");
    reg_xfer(1'b1, beam_addr(b, AYB_BEAM_CFG_QW + 16'h20), 32'h0BAD_0BAD, 4'hF, 3'b001, data, err,
             waits);
    reg_expect(err, "CFG_QW write while busy accepted");
    max_waits = waits;
    reg_xfer(1'b1, beam_addr(b, AYB_BEAM_CFG_C + 16'h100), 32'h0BAD_0BAD, 4'hF, 3'b001, data, err,
             waits);
    reg_expect(err, "CFG_C write while busy accepted");
    if (waits > max_waits) max_waits = waits;
    measure(
        $sformatf(
        "beam %0d: refused RAM window writes during the commit copy waited up to %0d", b, max_waits
        ));
    reg_wait_commit(b, REG_COMMIT_LIMIT + 100, polls);
    measure($sformatf("beam %0d: COMMIT_BUSY seen clear after %0d polls", b, polls));
    rd_only(beam_addr(b, AYB_BEAM_CFG_K));
    rd_only(beam_addr(b, AYB_BEAM_CFG_SCALE));
    rd_only(beam_addr(b, AYB_BEAM_CFG_TTD_LO));
    rd_only(beam_addr(b, AYB_BEAM_CFG_F + 16'h8));
    rd_only(beam_addr(b, AYB_BEAM_CFG_QW + 16'h20));
    rd_only(beam_addr(b, AYB_BEAM_CFG_C + 16'h100));
    wr(beam_addr(b, AYB_BEAM_CFG_K), 32'd4);
    rd_only(beam_addr(b, AYB_BEAM_CFG_K));
  end
  rd_only(AYB_REG_INT_STATUS);
  reg_summary();
endtask

// WAIT STATES AND LIVE READ-BACK
task automatic reg_measure_waits(string what, logic [15:0] addr, bit write, int least, int most);
  logic [31:0] data;
  bit err;
  int waits;
  reg_xfer(write, addr, rng.bits32(), write ? 4'hF : 4'h0, 3'b001, data, err, waits);
  reg_expect(waits >= least && waits <= most, $sformatf(
             "%s: %0d wait states, expected %0d to %0d", what, waits, least, most));
  measure($sformatf("%s: %0d wait states", what, waits));
endtask

task automatic test_regs_live();
  logic [31:0] data;
  bit err;
  int waits;
  int most = 0;
  longint polls;
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;

  // right after reset the constraint RAMs are being cleared
  reg_measure_waits("CFG_C read just after reset", beam_addr(0, AYB_BEAM_CFG_C + 16'h10), 1'b0,
                    REG_READ_WAITS, REG_RAM_READ_WAITS);
  reg_measure_waits("CFG_QW write just after reset", beam_addr(1, AYB_BEAM_CFG_QW), 1'b1, REG_WAITS,
                    REG_RAM_WRITE_WAITS);
  tick(300);
  reg_measure_waits("CFG_C read, idle", beam_addr(0, AYB_BEAM_CFG_C + 16'h14), 1'b0, REG_READ_WAITS,
                    REG_READ_WAITS);
  reg_measure_waits("CFG_C write, idle", beam_addr(1, AYB_BEAM_CFG_C + 16'h314), 1'b1, REG_WAITS,
                    REG_WAITS);
  reg_measure_waits("CFG_QW read, idle", beam_addr(0, AYB_BEAM_CFG_QW + 16'h4), 1'b0,
                    REG_READ_WAITS, REG_READ_WAITS);
  reg_measure_waits("CFG_QW write, idle", beam_addr(1, AYB_BEAM_CFG_QW + 16'h8), 1'b1, REG_WAITS,
                    REG_WAITS);
  reg_measure_waits("CFG_F write", beam_addr(1, AYB_BEAM_CFG_F), 1'b1, REG_WAITS, REG_WAITS);
  reg_measure_waits("CFG_F read", beam_addr(1, AYB_BEAM_CFG_F), 1'b0, REG_READ_WAITS,
                    REG_READ_WAITS);
  reg_measure_waits("SHADOW_W write", beam_addr(0, AYB_BEAM_SHADOW_W + 16'h8), 1'b1, REG_WAITS,
                    REG_WAITS);
  reg_measure_waits("LIVE_W read", beam_addr(1, AYB_BEAM_LIVE_W + 16'h8), 1'b0, REG_READ_WAITS,
                    REG_READ_WAITS);
  reg_measure_waits("CAL write", elem_addr(9, AYB_ELEM_CAL), 1'b1, REG_WAITS, REG_WAITS);
  reg_measure_waits("CAL read", elem_addr(9, AYB_ELEM_CAL), 1'b0, REG_WAITS, REG_WAITS);
  reg_measure_waits("INT_STATUS read", AYB_REG_INT_STATUS, 1'b0, REG_WAITS, REG_WAITS);
  reg_measure_waits("COUNTER_LO read", AYB_REG_COUNTER_LO, 1'b0, REG_READ_WAITS, REG_READ_WAITS);
  reg_measure_waits("BEAM_STATUS read", beam_addr(0, AYB_BEAM_STATUS), 1'b0, REG_WAITS, REG_WAITS);

  // the other beam's RAM during a commit copy
  wr(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  for (int i = 0; i < 8; i++) begin
    reg_xfer(1'b0, beam_addr(1, AYB_BEAM_CFG_QW + 16'(4 * i)), 32'h0, 4'h0, 3'b001, data, err,
             waits);
    if (waits > most) most = waits;
  end
  measure($sformatf("CFG_QW reads of beam 1 during a beam 0 commit: up to %0d wait states", most));
  most = 0;
  wr(beam_addr(1, AYB_BEAM_CFG_COMMIT), 32'h1);
  reg_xfer(1'b0, beam_addr(1, AYB_BEAM_CFG_C), 32'h0, 4'h0, 3'b001, data, err, waits);
  reg_expect(waits >= REG_READ_WAITS && waits <= REG_RAM_READ_WAITS, $sformatf(
             "CFG_C read during its commit copy: %0d wait states", waits));
  measure($sformatf("CFG_C read of the beam in its commit copy: %0d wait states", waits));
  reg_wait_commit(0, REG_COMMIT_LIMIT + 100, polls);
  reg_wait_commit(1, REG_COMMIT_LIMIT + 100, polls);

  // live registers after manual swaps, both beams, twice
  for (int b = 0; b < AYB_NUM_BEAM; b++) enable_beam(b, 1'b1);
  stream_on = 1'b1;
  for (int round = 0; round < 2; round++) begin
    for (int b = 0; b < AYB_NUM_BEAM; b++) begin
      load_shadow(b, 16, 18 + round, 1'b1);
      swap_soon(b, 4 + b);
    end
    tick(10);
    for (int b = 0; b < AYB_NUM_BEAM; b++) begin
      for (int i = 0; i < AYB_NUM_DOF; i++) begin
        rd_only(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)));
        rd_only(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)));
      end
      rd_only(beam_addr(b, AYB_BEAM_LIVE_SCALE));
      rd_only(beam_addr(b, AYB_BEAM_LIVE_TTD_LO));
      rd_only(beam_addr(b, AYB_BEAM_LIVE_TTD_HI));
      rd_only(beam_addr(b, AYB_BEAM_SHADOW_SCALE));
      rd_only(beam_addr(b, AYB_BEAM_SHADOW_TTD_LO));
      rd_only(beam_addr(b, AYB_BEAM_SHADOW_TTD_HI));
      rd_only(beam_addr(b, AYB_BEAM_STATUS));
    end
  end

  // the live bank cannot be written, also right after a swap
  load_shadow(0, 16, 20, 1'b1);
  swap_soon(0, 3);
  for (int i = 0; i < 4; i++) begin
    wr(beam_addr(0, AYB_BEAM_LIVE_W + 16'(4 * i)), rng.bits32());
    rd_only(beam_addr(0, AYB_BEAM_LIVE_W + 16'(4 * i)));
  end
  wr(beam_addr(0, AYB_BEAM_LIVE_SCALE), rng.bits32());
  tick(20);
  rd_only(beam_addr(0, AYB_BEAM_LIVE_SCALE));
  stream_on = 1'b0;
  reg_summary();
endtask

// INTERRUPT SOURCES WITHOUT THE ENGINE
task automatic reg_cause(int source);
  int beam = (source % 2 == 0) ? 0 : 1;
  case (source)
    AYB_INT_LANE_MISMATCH: begin
      mismatch_permille = 1000;
      tick(3);
      mismatch_permille = 0;
    end
    AYB_INT_ELEM_SAT: begin
      random_bits = 16;
      wr(elem_addr(6, AYB_ELEM_CAL), 32'h0000_7FFF);
      tick(8);
      wr(elem_addr(6, AYB_ELEM_CAL), AYB_CAL_RST);
      random_bits = 15;
    end
    AYB_INT_BEAM0_OVERFLOW, AYB_INT_BEAM1_OVERFLOW: begin
      beam = source - AYB_INT_BEAM0_OVERFLOW;
      load_shadow(beam, 16, 2, 1'b0);
      swap_soon(beam, 3);
      tick(24);
      load_shadow(beam, 14, 20, 1'b1);
      swap_soon(beam, 3);
    end
    AYB_INT_BEAM0_SWAP, AYB_INT_BEAM1_SWAP: swap_soon(source - AYB_INT_BEAM0_SWAP, 5);
    AYB_INT_BEAM0_LATE, AYB_INT_BEAM1_LATE: begin
      arm(source - AYB_INT_BEAM0_LATE, tb_count - 64'd20);
      tick(4);
    end
    AYB_INT_BEAM0_ARM_CANCEL, AYB_INT_BEAM1_ARM_CANCEL: begin
      beam = source - AYB_INT_BEAM0_ARM_CANCEL;
      arm(beam, tb_count + 64'd20000);
      wr(beam_addr(beam, AYB_BEAM_CTRL), 32'h3);
      rd_only(beam_addr(beam, AYB_BEAM_STATUS));
      wr(beam_addr(beam, AYB_BEAM_CTRL), 32'h1);
    end
    AYB_INT_BEAM0_COMMIT, AYB_INT_BEAM1_COMMIT: begin
      longint polls;
      beam = source - AYB_INT_BEAM0_COMMIT;
      wr(beam_addr(beam, AYB_BEAM_CFG_COMMIT), 32'h1);
      reg_wait_commit(beam, REG_COMMIT_LIMIT + 100, polls);
    end
    default: fail($sformatf("no stimulus for interrupt source %0d", source));
  endcase
endtask

task automatic test_int_sources();
  int sources[$] = '{
      AYB_INT_LANE_MISMATCH,
      AYB_INT_ELEM_SAT,
      AYB_INT_BEAM0_OVERFLOW,
      AYB_INT_BEAM1_OVERFLOW,
      AYB_INT_BEAM0_SWAP,
      AYB_INT_BEAM1_SWAP,
      AYB_INT_BEAM0_LATE,
      AYB_INT_BEAM1_LATE,
      AYB_INT_BEAM0_ARM_CANCEL,
      AYB_INT_BEAM1_ARM_CANCEL,
      AYB_INT_BEAM0_COMMIT,
      AYB_INT_BEAM1_COMMIT
  };
  logic [31:0] one;
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    load_shadow(b, 14, 20, 1'b1);
    arm(b, 64'h0);
    enable_beam(b, 1'b1);
  end
  stream_on = 1'b1;
  tick(40);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);

  // each source alone: set, gated by its enable, kept by other clears, cleared by its own
  foreach (sources[n]) begin
    one = 32'h1 << sources[n];
    wr(AYB_REG_INT_ENABLE, 32'h0);
    reg_cause(sources[n]);
    tick(REG_EVENT_DELAY + 6);
    wr(AYB_REG_INT_STATUS, REG_INT_ALL & ~one);
    wr(AYB_REG_ELEM_SAT, 32'hFFFF);
    rd_only(AYB_REG_INT_STATUS);
    wr(AYB_REG_INT_ENABLE, REG_INT_ALL & ~one);
    rd_only(AYB_REG_INT_STATUS);
    wr(AYB_REG_INT_ENABLE, one);
    rd_only(AYB_REG_INT_STATUS);
    reg_expect(irq, $sformatf("irq low with INT_STATUS bit %0d set and enabled", sources[n]));
    wr(AYB_REG_INT_STATUS, 32'h0);
    wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF, 4'h0);
    rd_only(AYB_REG_INT_STATUS);
    wr(AYB_REG_INT_STATUS, one);
    rd_only(AYB_REG_INT_STATUS);
    reg_expect(!irq, $sformatf("irq high after clearing INT_STATUS bit %0d", sources[n]));
  end

  // a clear in the clock of an event leaves the bit set: events in every clock
  wr(AYB_REG_INT_ENABLE, REG_INT_ALL);
  mismatch_permille = 1000;
  tick(40);
  repeat (6) begin
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_LANE_MISMATCH);
    rd_only(AYB_REG_INT_STATUS);
    reg_expect(irq, "irq dropped while lane mismatches continue");
  end
  mismatch_permille = 0;
  tick(40);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  rd_only(AYB_REG_INT_STATUS);

  random_bits = 16;
  for (int e = 0; e < AYB_NUM_ELEM; e++) wr(elem_addr(e, AYB_ELEM_CAL), 32'h0000_7FFF);
  load_shadow(0, 16, 0, 1'b0);
  swap_soon(0, 3);
  tick(40);
  repeat (6) begin
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_ELEM_SAT);
    rd_only(AYB_REG_INT_STATUS);
    wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_BEAM0_OVERFLOW);
    rd_only(AYB_REG_INT_STATUS);
    wr(AYB_REG_ELEM_SAT, 32'hFFFF);
    rd_only(AYB_REG_ELEM_SAT);
  end
  stream_on = 1'b0;
  tick(40);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  wr(AYB_REG_ELEM_SAT, 32'hFFFF);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_ELEM_SAT);
  reg_summary();
endtask

// INTERRUPT SOURCES OF THE ENGINE, ON SINGLE WINDOWS
task automatic test_int_engine();
  logic [31:0] data;
  logic [31:0] expected;
  logic [31:0] low, high;
  longint unsigned start;
  longint unsigned start_index;
  longint run_taken, clear_taken, late_taken, late_start;
  longint seen, polls, commit_cycle;
  bit err;
  bit still_waiting;
  int waits;

  reg_engine_setup();
  wr(AYB_REG_INT_ENABLE, 32'h1 << AYB_INT_WINDOW_END);

  // normal window and solve, swap on time
  wr(AYB_REG_SWAP_OFFSET, 32'd28800);
  reg_single(start);
  enable_beam(1, 1'b0);  // long windows run without the beam model
  tick(2000);
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[AYB_ENG_ST_WINDOW_BIT], $sformatf("ENGINE_STATUS 0x%08h mid-window", data));
  reg_expect(!irq, "irq high before the window end");

  // a commit while the engine is busy waits, and locks the pending set
  reg_write_expect(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1, 1'b0, "commit during a window");
  commit_cycle = apb_done_cycle;
  reg_read(beam_addr(0, AYB_BEAM_STATUS), data);
  reg_expect(data[AYB_BEAM_ST_COMMIT_BIT], "COMMIT_BUSY clear after a commit during a window");
  reg_write_expect(beam_addr(0, AYB_BEAM_CFG_F), 32'h0000_4000, 1'b1, "CFG_F while busy");
  reg_write_expect(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1, 1'b1, "second commit while busy");
  reg_xfer(1'b1, beam_addr(0, AYB_BEAM_CFG_C), 32'h0000_7FFF, 4'hF, 3'b001, data, err, waits);
  reg_expect(err, "CFG_C write while busy accepted");

  reg_wait_beats(start + REG_WINDOW_BEATS - 100);
  reg_expect_int(AYB_INT_WINDOW_END, 1'b0, "100 beats before the window end");
  enable_beam(1, 1'b1);
  reg_wait_window_end(start);
  reg_wait_cycle(reg_end_cycle + REG_EVENT_DELAY + 1);
  reg_expect_int(AYB_INT_WINDOW_END, 1'b1, "window end");
  reg_expect(irq, "irq low with WINDOW_END set and enabled");
  reg_check_win_end("single window");
  wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_WINDOW_END);
  reg_expect(!irq, "irq high after clearing WINDOW_END");
  wr(AYB_REG_INT_ENABLE, 32'h1 << AYB_INT_SOLVE_DONE);
  enable_beam(1, 1'b0);

  reg_poll_int(AYB_INT_SOLVE_DONE, REG_SOLVE_LIMIT + 2 * REG_EVENT_DELAY, "solve", seen);
  measure($sformatf("SOLVE_DONE seen %0d cycles after the window-end beat", seen - reg_end_cycle));
  reg_expect(irq, "irq low with SOLVE_DONE set and enabled");
  tick(40);
  reg_read(AYB_REG_SOLVE_CYCLES, data);
  measure($sformatf("SOLVE_CYCLES %0d", data));
  reg_expect(data == REG_SOLVE_CYCLES_BEAM0, $sformatf(
             "SOLVE_CYCLES %0d, specified %0d", data, REG_SOLVE_CYCLES_BEAM0));
  reg_read(AYB_REG_SOLVE_STATUS, data);
  reg_expect(data == 32'h0, $sformatf("SOLVE_STATUS 0x%08h after a clean solve", data));
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[3:0] == 4'h0, $sformatf("ENGINE_STATUS 0x%08h after the solve", data));
  reg_expect_int(AYB_INT_BEAM0_SWAP, 1'b0, "before the swap point");
  reg_wait_beats(start + REG_WINDOW_BEATS + AYB_SWAP_OFFSET_MAX / 2 + REG_EVENT_DELAY + 1);
  reg_expect_int(AYB_INT_BEAM0_SWAP, 1'b1, "after the swap point");
  reg_expect_int(AYB_INT_BEAM0_LATE, 1'b0, "swap 28,800 samples after the window end");
  reg_read(beam_addr(0, AYB_BEAM_STATUS), data);
  still_waiting = data[AYB_BEAM_ST_COMMIT_BIT];
  measure($sformatf(
          "beam 0 COMMIT_BUSY %0d after the solve, %0d cycles after the commit",
          still_waiting,
          cycle - commit_cycle
          ));
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);

  // no room left: the swap is late; a waiting commit is taken by this window at the latest
  wr(AYB_REG_SWAP_OFFSET, 32'd0);
  reg_single(start);
  tick(REG_COMMIT_LIMIT + 40);
  reg_read(beam_addr(0, AYB_BEAM_STATUS), data);
  reg_expect(!data[AYB_BEAM_ST_COMMIT_BIT], "COMMIT_BUSY still set after the next window start");
  if (still_waiting) reg_expect_int(AYB_INT_BEAM0_COMMIT, 1'b1, "waiting commit");
  reg_wait_window_end(start);
  reg_poll_int(AYB_INT_SOLVE_DONE, REG_SOLVE_LIMIT + 2 * REG_EVENT_DELAY, "second solve", seen);
  tick(REG_EVENT_DELAY + 4);
  reg_expect_int(AYB_INT_BEAM0_SWAP, 1'b1, "swap offset 0");
  reg_expect_int(AYB_INT_BEAM0_LATE, 1'b1, "swap offset 0");
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_check_win_end("second window");

  // clearing ADAPTIVE in mid-solve discards the result
  wr(AYB_REG_SWAP_OFFSET, 32'd28800);
  reg_single(start);
  reg_wait_window_end(start);
  tick(3000);
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[3:0] != 4'h0, $sformatf("ENGINE_STATUS 0x%08h 3,000 cycles into a solve", data));
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h0);
  tick(REG_EVENT_DELAY + 4);
  reg_expect_int(AYB_INT_BEAM0_DISCARD, 1'b1, "ADAPTIVE cleared in mid-solve");
  reg_write_expect(beam_addr(0, AYB_BEAM_SHADOW_W), 32'h0001_0001, 1'b0,
                   "shadow write after clear");
  reg_wait_beats(start + REG_WINDOW_BEATS + AYB_SWAP_OFFSET_MAX / 2 + REG_EVENT_DELAY + 1);
  reg_expect_int(AYB_INT_BEAM0_SWAP, 1'b0, "after a discarded result");
  reg_expect_int(AYB_INT_BEAM0_DISCARD, 1'b1, "after a discarded result");
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);

  // no constraint: the Gram pivot of beam 0 is zero
  reg_engine_config(0, 1'b1);
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h1 << AYB_BEAM_ADAPTIVE_BIT);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_single(start);
  reg_wait_window_end(start);
  reg_poll_int(AYB_INT_SOLVE_DONE, REG_SOLVE_LIMIT + 2 * REG_EVENT_DELAY, "Gram fault solve", seen);
  tick(REG_EVENT_DELAY + 4);
  reg_expect_int(AYB_INT_BEAM0_FAULT, 1'b1, "zero constraint");
  reg_expect_int(AYB_INT_SOLVE_FAULT, 1'b0, "zero constraint");
  reg_read(AYB_REG_SOLVE_STATUS, data);
  reg_expect(
      data[AYB_SOL_ST_BEAM0_FAULT_BIT] && !data[AYB_SOL_ST_SHARED_FAULT_BIT]
             && data[AYB_SOL_ST_BEAM0_CAUSE_LSB+:4] == AYB_CAUSE_GRAM_PIVOT,
      $sformatf("SOLVE_STATUS 0x%08h with a zero constraint", data));

  // zero data: the first pivot of the shared factorization is zero
  source_kind = SRC_ZERO;
  tick(100);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_single(start);
  reg_wait_window_end(start);
  reg_poll_int(AYB_INT_SOLVE_DONE, REG_SOLVE_LIMIT + 2 * REG_EVENT_DELAY, "shared fault solve",
               seen);
  tick(REG_EVENT_DELAY + 4);
  reg_expect_int(AYB_INT_SOLVE_FAULT, 1'b1, "zero data");
  reg_expect_int(AYB_INT_BEAM0_FAULT, 1'b0, "zero data");
  reg_read(AYB_REG_SOLVE_STATUS, data);
  reg_expect(
      data[AYB_SOL_ST_SHARED_FAULT_BIT] && !data[AYB_SOL_ST_BEAM0_FAULT_BIT]
             && data[AYB_SOL_ST_PIVOT_LSB+:6] == 6'd0
             && data[AYB_SOL_ST_BEAM0_CAUSE_LSB+:4] == AYB_CAUSE_SHARED,
      $sformatf("SOLVE_STATUS 0x%08h with zero data", data));

  // zero data with no beam taking part: the shared fault still fires
  // Clear ADAPTIVE only after the fallback swap, so that nothing is discarded.
  reg_wait_beats(start + REG_WINDOW_BEATS + AYB_SWAP_OFFSET_MAX / 2 + REG_EVENT_DELAY + 1);
  reg_expect_int(AYB_INT_BEAM0_SWAP, 1'b1, "fallback swap after the shared fault");
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h0);
  tick(REG_EVENT_DELAY + 4);
  reg_expect_int(AYB_INT_BEAM0_DISCARD, 1'b0, "ADAPTIVE cleared with nothing pending");
  wr(AYB_REG_INT_ENABLE, 32'h1 << AYB_INT_SOLVE_FAULT);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_single(start);
  reg_wait_window_end(start);
  reg_expect(!irq, "irq high at the window end with only SOLVE_FAULT enabled");

  reg_wait_cycle(reg_end_cycle + REG_SOLVE_CYCLES_NONE + REG_EVENT_DELAY + 1);
  reg_read(AYB_REG_INT_STATUS, data);
  expected = (32'h1 << AYB_INT_WINDOW_END) | (32'h1 << AYB_INT_SOLVE_DONE)
      | (32'h1 << AYB_INT_SOLVE_FAULT);
  reg_expect(
      data == expected, $sformatf(
      "INT_STATUS 0x%08h after zero data with no beam taking part, expected 0x%08h", data, expected
      ));
  reg_expect(irq, "irq low with SOLVE_FAULT set and enabled");
  reg_read(AYB_REG_SOLVE_STATUS, data);
  expected = (32'h1 << AYB_SOL_ST_SHARED_FAULT_BIT) | (32'h1 << AYB_SOL_ST_NONFINITE_BIT);
  reg_expect(
      data == expected, $sformatf(
      "SOLVE_STATUS 0x%08h with zero data and no beam taking part, expected 0x%08h", data, expected
      ));
  reg_read(AYB_REG_SOLVE_CYCLES, data);
  reg_expect(data == REG_SOLVE_CYCLES_NONE, $sformatf(
             "SOLVE_CYCLES %0d with no beam taking part, specified %0d", data, REG_SOLVE_CYCLES_NONE
             ));
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[3:0] == 4'h0, $sformatf("ENGINE_STATUS 0x%08h after the solve", data));
  wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_SOLVE_FAULT);
  reg_read(AYB_REG_INT_STATUS, data);
  reg_expect(!irq, "irq high after clearing SOLVE_FAULT");
  wr(AYB_REG_INT_ENABLE, 32'h1 << AYB_INT_SOLVE_DONE);
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h1 << AYB_BEAM_ADAPTIVE_BIT);
  source_kind = SRC_RANDOM;

  // RUN set during the read-out of a single window defers the first start
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_single(start);
  reg_wait_window_end(start);
  tick(4);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_RUN_BIT);
  run_taken   = apb_done_cycle - 1;
  late_taken  = -1;
  clear_taken = run_taken;
  while (late_taken < 0 && cycle < run_taken + 2000) begin
    reg_read(AYB_REG_INT_STATUS, data);
    if (data[AYB_INT_WINDOW_LATE]) late_taken = apb_done_cycle - 1;
    else clear_taken = apb_done_cycle - 1;
  end
  reg_expect(late_taken >= 0, "RUN set in the read-out: WINDOW_LATE not set within 2,000 cycles");
  measure($sformatf(
          "WINDOW_LATE seen %0d cycles after the window-end beat", late_taken + 1 - reg_end_cycle));

  // deferred start beat, from the WIN_END of its window
  // The stream has no gaps, so the beat of index X is on the ports in cycle
  // last_beat_cycle - (last_index - X) / 2.
  wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_WINDOW_END);
  reg_poll_int(AYB_INT_WINDOW_END, REG_WINDOW_BEATS + 2000, "deferred window end", seen);
  reg_read(AYB_REG_WIN_END_LO, low);
  reg_read(AYB_REG_WIN_END_HI, high);
  start_index = ({high[15:0], low} - 48'(2 * REG_WINDOW_BEATS)) & 64'hFFFF_FFFF_FFFF;
  late_start  = last_beat_cycle - longint'((last_index - start_index) & 64'hFFFF_FFFF_FFFF) / 2;
  measure($sformatf(
          "deferred start beat %0d cycles after the window-end beat, RUN taken %0d cycles after it",
          late_start - reg_end_cycle,
          run_taken - reg_end_cycle
          ));
  reg_expect(late_start > run_taken, $sformatf(
             "deferred start beat in cycle %0d, not after the RUN write taken in cycle %0d",
             late_start,
             run_taken
             ));
  reg_expect(late_start == reg_end_cycle + REG_READOUT_LAST, $sformatf(
             "deferred start beat %0d cycles after the window-end beat, expected %0d",
             late_start - reg_end_cycle,
             REG_READOUT_LAST
             ));
  reg_expect(clear_taken < late_start + REG_LATE_FROM && late_taken >= late_start + REG_LATE_FROM,
             $sformatf(
             "WINDOW_LATE read clear in cycle %0d and set in cycle %0d, start beat in cycle %0d",
             clear_taken,
             late_taken,
             late_start
             ));
  wr(AYB_REG_ENGINE_CTRL, 32'h0);
  tick(REG_ABORT_STOP + REG_EVENT_DELAY + 1);
  reg_expect_int(AYB_INT_ABORT_DONE, 1'b1, "RUN cleared");
  enable_beam(1, 1'b1);
  tick(100);
  reg_summary();
endtask

// RESET ALONE AND IN MID-TRAFFIC
// After the release, an access whose first access cycle is the first, second or
// third cycle out of reset, with a lane beat in the first one. The APB port
// opens in the second cycle, so an access that starts in the first one has one
// wait state more than its class.
localparam int REG_FIRST_WRITE = 0;  // register write, BEAM_CTRL of beam 0
localparam int REG_FIRST_BANK_READ = 1;  // weight-bank read, LIVE_W of beam 1
localparam int REG_FIRST_REFUSED = 2;  // write to a read-only register
localparam int REG_FIRST_KINDS = 3;

task automatic reg_release_and_access(int low_cycles, bit traffic_after, int delay = 0,
                                      int kind = REG_FIRST_WRITE);
  longint first;
  logic [15:0] addr;
  logic [31:0] data;
  bit write, refused, err;
  int waits, expected_waits;
  string what;
  case (kind)
    REG_FIRST_BANK_READ: begin
      write = 1'b0;
      addr = beam_addr(1, AYB_BEAM_LIVE_W + 16'h3C);
      refused = 1'b0;
      expected_waits = REG_READ_WAITS;
      what = "LIVE_W read";
    end
    REG_FIRST_REFUSED: begin
      write = 1'b1;
      addr = AYB_REG_VERSION;
      refused = 1'b1;
      expected_waits = REG_WAITS;
      what = "VERSION write";
    end
    default: begin
      write = 1'b1;
      addr = beam_addr(0, AYB_BEAM_CTRL);
      refused = 1'b0;
      expected_waits = REG_WAITS;
      what = "BEAM_CTRL write";
    end
  endcase
  if (delay == 0) expected_waits++;

  tick(low_cycles);
  rst_n <= 1'b1;
  tick(1);
  #(DRIVE_DELAY / 2);
  first = cycle + 1;
  if (traffic_after) stream_on = 1'b1;
  if (delay > 0) begin
    tick(delay);
    #(DRIVE_DELAY / 2);
  end
  reg_xfer(write, addr, 32'h1, write ? 4'hF : 4'h0, 3'b001, data, err, waits);
  reg_expect(
      err == refused && setup_cycle + 1 == first + delay &&
             apb_done_cycle == first + delay + expected_waits,
      $sformatf(
      "%s starting in cycle %0d out of reset: pslverr %0d, completed in cycle %0d, not %0d",
      what,
      delay + 1,
      err,
      apb_done_cycle,
      first + delay + expected_waits
      ));
  measure($sformatf(
          "%s starting in cycle %0d out of reset completes in cycle %0d, lanes valid %04h",
          what,
          delay + 1,
          apb_done_cycle - first + 1,
          elem_valid
          ));
endtask

task automatic test_reset_alone();
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;

  // quiet reset: no traffic, no access
  reg_scramble();
  tick(20);
  #(HALF_PERIOD / 3);
  rst_n = 1'b0;
  reg_release_and_access(5, 1'b1);
  tick(30);
  rd_only(AYB_REG_COUNTER_LO);
  stream_on = 1'b0;
  reg_read_all(1'b0);

  // reset in mid-traffic with sticky bits, irq, arms and an access in flight
  for (int round = 0; round < 3; round++) begin
    reg_scramble();
    for (int b = 0; b < AYB_NUM_BEAM; b++) begin
      arm(b, tb_count + 64'(30 + b));
      enable_beam(b, 1'b1);
    end
    wr(AYB_REG_INT_ENABLE, REG_INT_ALL);
    stream_on = 1'b1;
    mismatch_permille = 100;
    tick(50);
    mismatch_permille = 0;
    arm(0, tb_count + 64'd5000);
    fork
      case (round)
        0: wr(elem_addr(7, AYB_ELEM_CAL), 32'h2222_3333);
        1: wr(beam_addr(1, AYB_BEAM_CFG_QW + 16'h44), 32'h4444_5555);
        default: rd_only(beam_addr(0, AYB_BEAM_CFG_C + 16'h8));
      endcase
      begin
        tick(1);
        #(HALF_PERIOD / 3);
        rst_n = 1'b0;
      end
    join
    reg_release_and_access(1 + round, 1'b1);
    tick(30);
    rd_only(AYB_REG_INT_STATUS);
    rd_only(AYB_REG_COUNTER_LO);
    stream_on = 1'b0;
    reg_read_all(round == 0);
  end
  reg_summary();
endtask

// ACCESS IN THE FIRST THREE CYCLES OUT OF RESET
// A quiet reset, a reset in mid-traffic and a reset in mid-solve, three times
// each. After every reset one access starts in the first, second or third cycle
// out of reset, and over the three contexts each kind of access meets each of
// the three cycles once.
task automatic test_reset_first();
  logic [31:0] data;
  longint unsigned start;
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;

  // quiet
  for (int delay = 0; delay < 3; delay++) begin
    reg_scramble();
    tick(20);
    #(HALF_PERIOD / 3);
    rst_n = 1'b0;
    reg_release_and_access(3 + delay, 1'b0, delay, delay % REG_FIRST_KINDS);
    tick(20);
    rd_only(AYB_REG_COUNTER_LO);
    reg_read_all(1'b0);
  end

  // mid-traffic, with arms pending and an access in flight
  for (int delay = 0; delay < 3; delay++) begin
    for (int b = 0; b < AYB_NUM_BEAM; b++) begin
      load_shadow(b, 14, 19, 1'b1);
      arm(b, tb_count + 64'(40 + b));
      enable_beam(b, 1'b1);
    end
    stream_on = 1'b1;
    tick(30 + 5 * delay);
    fork
      wr(elem_addr(delay, AYB_ELEM_CAL), rng.bits32());
      begin
        tick(1);
        #(HALF_PERIOD / 3);
        rst_n = 1'b0;
      end
    join
    reg_release_and_access(2, 1'b1, delay, (delay + 1) % REG_FIRST_KINDS);
    tick(30);
    rd_only(AYB_REG_INT_STATUS);
    rd_only(AYB_REG_COUNTER_LO);
    stream_on = 1'b0;
    tick(30);
  end

  // mid-solve, with a constraint read in flight
  for (int delay = 0; delay < 3; delay++) begin
    reg_engine_setup();
    reg_single(start);
    reg_wait_window_end(start);
    tick(2500);
    reg_read(AYB_REG_ENGINE_STATUS, data);
    reg_expect(data[3:0] != 4'h0, $sformatf("ENGINE_STATUS 0x%08h in the solve", data));
    fork
      rd_only(beam_addr(0, AYB_BEAM_CFG_C + 16'(8 * delay)));
      begin
        tick(1);
        #(HALF_PERIOD / 3);
        rst_n = 1'b0;
      end
    join
    reg_release_and_access(2, 1'b1, delay, (delay + 2) % REG_FIRST_KINDS);
    tick(30);
    rd_only(AYB_REG_COUNTER_LO);
    rd_only(AYB_REG_ENGINE_STATUS);
    rd_only(AYB_REG_INT_STATUS);
  end
  stream_on = 1'b0;
  tick(30);
  reg_summary();
endtask

// RESET IN THE MIDDLE OF A SOLVE
task automatic test_reset_solve();
  logic [31:0] data;
  longint unsigned start;
  longint seen;
  reg_engine_setup();
  wr(AYB_REG_INT_ENABLE, REG_INT_ALL);
  reg_single(start);
  enable_beam(1, 1'b0);
  reg_wait_window_end(start);
  enable_beam(1, 1'b1);
  tick(2500);
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[3:0] != 4'h0, $sformatf("ENGINE_STATUS 0x%08h in the solve", data));
  fork
    wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'h40), 32'h1357_2468);
    begin
      tick(1);
      #(HALF_PERIOD / 3);
      rst_n = 1'b0;
    end
  join
  reg_release_and_access(2, 1'b1);
  tick(30);
  rd_only(AYB_REG_COUNTER_LO);
  reg_read_all(1'b1);

  // nothing of the solve may come back after the reset
  enable_beam(0, 1'b0);
  reg_wait_beats(REG_SOLVE_LIMIT + 2000);
  reg_read_all(1'b0);
  rd_only(AYB_REG_INT_STATUS);

  // and the engine runs normally again
  enable_beam(0, 1'b0);
  reg_engine_config(0, 1'b0);
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h1 << AYB_BEAM_ADAPTIVE_BIT);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_single(start);
  reg_wait_window_end(start);
  reg_poll_int(AYB_INT_SOLVE_DONE, REG_SOLVE_LIMIT + 2 * REG_EVENT_DELAY, "solve after reset",
               seen);
  reg_check_win_end("window after reset");
  reg_read(AYB_REG_SOLVE_STATUS, data);
  reg_expect(data == 32'h0, $sformatf("SOLVE_STATUS 0x%08h after reset", data));
  reg_summary();
endtask

// ENGINE ABORT IN MID-WINDOW AND IN MID-SOLVE
task automatic reg_abort(logic [31:0] control, string what);
  logic [31:0] data;
  longint abort_cycle;
  enable_beam(1, 1'b1);
  tick(20);
  wr(AYB_REG_ENGINE_CTRL, control);
  abort_cycle = apb_done_cycle;
  reg_first_access(what);
  reg_wait_cycle(abort_cycle + REG_ABORT_STOP + 1);
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[3:0] == 4'h0, $sformatf(
             "%s: ENGINE_STATUS 0x%08h after %0d cycles", what, data, REG_ABORT_STOP));
  reg_wait_cycle(abort_cycle + REG_ABORT_STOP + REG_EVENT_DELAY + 1);
  reg_expect_int(AYB_INT_ABORT_DONE, 1'b1, what);
  rd_only(AYB_REG_ENGINE_CTRL);
endtask

task automatic test_abort_engine();
  logic [31:0] data;
  longint unsigned start;
  longint seen, polls;
  bit still_idle;
  reg_engine_setup();

  // mid-window, with RUN kept high: no further window may start
  wr(AYB_REG_WIN_INTERVAL, AYB_WIN_INTERVAL_MIN);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_RUN_BIT);
  start = reg_beats - longint'(last_beat_cycle - (apb_done_cycle - 1));
  enable_beam(1, 1'b0);
  tick(6000);
  reg_write_expect(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1, 1'b0, "commit during a window");
  reg_abort(32'h1 << AYB_ENG_ABORT_BIT | 32'h1 << AYB_ENG_RUN_BIT, "abort in mid-window");
  reg_wait_commit(0, REG_COMMIT_LIMIT + 100, polls);
  reg_expect_int(AYB_INT_BEAM0_COMMIT, 1'b1, "commit waiting at an abort with RUN kept");
  enable_beam(1, 1'b0);
  reg_wait_beats(start + AYB_SNAP_PERIOD * AYB_WIN_INTERVAL_MIN + REG_WINDOW_BEATS + 100);
  reg_expect_int(AYB_INT_WINDOW_END, 1'b0, "after an abort with RUN kept");
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[3:0] == 4'h0, $sformatf("ENGINE_STATUS 0x%08h long after the abort", data));
  reg_check_live(0, 1'b1, "abort in mid-window");
  wr(AYB_REG_ENGINE_CTRL, 32'h0);
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);

  // mid-solve with RUN low: no result, no swap, the live bank stays
  reg_single(start);
  reg_wait_window_end(start);
  tick(4000);
  wr(AYB_REG_INT_STATUS, 32'h1 << AYB_INT_BEAM0_COMMIT);
  reg_read(beam_addr(0, AYB_BEAM_STATUS), data);
  still_idle = !data[AYB_BEAM_ST_COMMIT_BIT];
  reg_write_expect(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1, !still_idle, "commit during a solve");
  reg_abort(32'h1 << AYB_ENG_ABORT_BIT, "abort in mid-solve");
  if (still_idle) begin
    reg_wait_commit(0, REG_COMMIT_LIMIT + 100, polls);
    reg_expect_int(AYB_INT_BEAM0_COMMIT, 1'b1, "commit waiting at an abort with RUN low");
  end
  enable_beam(1, 1'b0);
  reg_wait_beats(start + REG_WINDOW_BEATS + AYB_SWAP_OFFSET_MAX / 2 + REG_EVENT_DELAY + 1);
  reg_expect_int(AYB_INT_SOLVE_DONE, 1'b0, "after an abort in mid-solve");
  reg_expect_int(AYB_INT_BEAM0_SWAP, 1'b0, "after an abort in mid-solve");
  reg_check_live(0, 1'b1, "abort in mid-solve");

  // SINGLE with RUN low starts the engine again
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_single(start);
  reg_wait_window_end(start);
  reg_poll_int(AYB_INT_SOLVE_DONE, REG_SOLVE_LIMIT + 2 * REG_EVENT_DELAY, "solve after abort",
               seen);
  reg_check_win_end("window after abort");
  enable_beam(1, 1'b1);
  tick(100);
  reg_summary();
endtask

// EVERY STROBE PATTERN ON EVERY WORD OF A RAM WINDOW, BOTH BEAMS
task automatic test_regs_strobe_ram(logic [15:0] window, int words);
  for (int b = 0; b < AYB_NUM_BEAM; b++)
    for (int i = 0; i < words; i++) reg_strobe_sweep(beam_addr(b, window + 16'(4 * i)));
  reg_read_all(1'b1);
  reg_summary();
endtask

// RESET IN MID-SOLVE WITH EITHER OR BOTH BEAMS ADAPTIVE
// A manual beam streams under the model, an adaptive one starts from a known
// live bank.
task automatic reg_engine_setup_beams(logic [1:0] adaptive);
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    if (!adaptive[b]) begin
      load_shadow(b, 14, 19, 1'b1);
      arm(b, 64'h0);
      enable_beam(b, 1'b1);
    end
  end
  stream_on = 1'b1;
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    if (adaptive[b]) begin
      reg_load_live(b);
      reg_engine_config(b, 1'b0);
      wr(beam_addr(b, AYB_BEAM_CTRL), 32'h1 << AYB_BEAM_ADAPTIVE_BIT);
    end
  end
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
endtask

task automatic reg_enable_manual(logic [1:0] adaptive, bit enable);
  for (int b = 0; b < AYB_NUM_BEAM; b++) if (!adaptive[b]) enable_beam(b, enable);
endtask

task automatic reg_reset_solve(logic [1:0] adaptive);
  logic [31:0] data;
  longint unsigned start;
  longint seen;
  string what = $sformatf("adaptive beams %b", adaptive);
  int weights;

  reg_engine_setup_beams(adaptive);
  wr(AYB_REG_INT_ENABLE, REG_INT_ALL);
  reg_single(start);
  reg_enable_manual(adaptive, 1'b0);
  reg_wait_window_end(start);
  reg_enable_manual(adaptive, 1'b1);
  tick(2500);
  reg_read(AYB_REG_ENGINE_STATUS, data);
  reg_expect(data[3:0] != 4'h0, $sformatf("%s: ENGINE_STATUS 0x%08h in the solve", what, data));

  // reset asserted inside an access to an adaptive beam's RAM window
  fork
    rd_only(beam_addr(adaptive[1] ? 1 : 0, AYB_BEAM_CFG_C + 16'h24));
    begin
      tick(1);
      #(HALF_PERIOD / 3);
      rst_n = 1'b0;
    end
  join
  reg_release_and_access(3, 1'b1);
  tick(30);
  rd_only(AYB_REG_COUNTER_LO);
  reg_read_all(1'b1);

  // nothing of the solve may come back: both beams stream bank 0 under the model
  enable_beam(1, 1'b1);
  reg_wait_beats(REG_SOLVE_LIMIT + 2000);
  reg_read_all(1'b0);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_SOLVE_STATUS);
  rd_only(AYB_REG_SOLVE_CYCLES);
  enable_beam(0, 1'b0);
  enable_beam(1, 1'b0);

  // a clean restart with the same beams
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    if (adaptive[b]) begin
      reg_engine_config(b, 1'b0);
      wr(beam_addr(b, AYB_BEAM_CTRL), 32'h1 << AYB_BEAM_ADAPTIVE_BIT);
    end
  end
  wr(AYB_REG_INT_STATUS, REG_INT_ALL);
  reg_single(start);
  reg_wait_window_end(start);
  reg_poll_int(AYB_INT_SOLVE_DONE, REG_SOLVE_LIMIT + 2 * REG_EVENT_DELAY, "solve after reset",
               seen);
  reg_check_win_end($sformatf("%s: window after reset", what));
  reg_read(AYB_REG_SOLVE_STATUS, data);
  reg_expect(data == 32'h0, $sformatf("%s: SOLVE_STATUS 0x%08h after reset", what, data));
  reg_read(AYB_REG_SOLVE_CYCLES, data);
  reg_expect(data > 0 && data <= REG_SOLVE_LIMIT, $sformatf(
             "%s: SOLVE_CYCLES %0d after reset", what, data));
  measure($sformatf("%s: SOLVE_CYCLES %0d after the reset", what, data));
  reg_wait_beats(start + REG_WINDOW_BEATS + AYB_SWAP_OFFSET_MAX / 2 + REG_EVENT_DELAY + 1);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    reg_expect_int(AYB_INT_BEAM0_SWAP + b, adaptive[b], $sformatf("%s: swap of beam %0d", what, b));
    reg_expect_int(AYB_INT_BEAM0_LATE + b, 1'b0, $sformatf("%s: swap of beam %0d", what, b));
    reg_read(beam_addr(b, AYB_BEAM_STATUS), data);
    reg_expect(
        data[AYB_BEAM_ST_LIVE_BIT] == adaptive[b], $sformatf(
        "%s: beam %0d BEAM_STATUS.LIVE %0d after the restart", what, b, data[AYB_BEAM_ST_LIVE_BIT]
        ));
    if (adaptive[b]) begin
      // the solver writes the committed shift and TTD with its weights
      reg_read(beam_addr(b, AYB_BEAM_LIVE_SCALE), data);
      reg_expect(data[13:8] == 6'd15, $sformatf("%s: beam %0d LIVE_SCALE 0x%08h", what, b, data));
      reg_read(beam_addr(b, AYB_BEAM_LIVE_TTD_LO), data);
      reg_expect(data == 32'h3333_3333, $sformatf("%s: beam %0d LIVE_TTD_LO 0x%08h", what, b, data
                 ));
      reg_read(beam_addr(b, AYB_BEAM_LIVE_TTD_HI), data);
      reg_expect(data == 32'h3333_3333, $sformatf("%s: beam %0d LIVE_TTD_HI 0x%08h", what, b, data
                 ));
      weights = 0;
      for (int i = 0; i < AYB_NUM_DOF; i++) begin
        reg_read(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)), data);
        if (data != 32'h0) weights++;
      end
      reg_expect(weights > 0, $sformatf("%s: beam %0d solved weights all zero", what, b));
    end
  end
  reg_summary();
endtask

task automatic test_reset_solve_both();
  reg_reset_solve(2'b11);
endtask

task automatic test_reset_solve_beam1();
  reg_reset_solve(2'b10);
endtask

// SHADOW WRITE HELD ACROSS TWO SWAPS
// The second arm is taken in the cycle in which the first swap is decided, so
// the second swap can come while a shadow write is still held.
task automatic test_shadow_hold_two();
  longint unsigned index;
  longint swap_cycle;
  logic [31:0] data;
  bit err;
  int waits;
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  load_shadow(0, 15, 19, 1'b1);
  arm(0, 64'h0);
  enable_beam(0, 1'b1);
  stream_on = 1'b1;
  tick(40);
  for (int beats = 1; beats <= 8; beats++) begin
    load_shadow(0, 15, 18 + beats % 3, 1'b1);
    index = tb_count + 80 + 64'(beats % 2);
    arm(0, index);
    wr(beam_addr(0, AYB_BEAM_ARM_HI), 32'(index >> 32));
    wait_index_before(index);
    swap_cycle = cycle + 1;
    wr(beam_addr(0, AYB_BEAM_ARM_LO), 32'(index + 2 * beats));
    reg_xfer(1'b1, beam_addr(0, AYB_BEAM_SHADOW_SCALE), scale_for((beats % 2 != 0) ? 26 : 10), 4'hF,
             3'b001, data, err, waits);
    measure($sformatf(
            "second swap %0d beats later: shadow write completes at swap beat + %0d, %0d waits",
            beats,
            apb_done_cycle - swap_cycle,
            waits
            ));
    wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'h4), random_weight(16));
    tick(60);
  end
endtask
