// DIRECTED LANE PATTERNS
localparam int DIRECTED_BEATS = 8;  // pattern period, two positions per beat

// The file source replays adapt_stim in a loop, so these tests write their own
// beats there. Position p of the stream reads slot p mod 16 while no reset and
// no other source has run.
function automatic void directed_clear();
  adapt_beats = DIRECTED_BEATS;
  for (int beat = 0; beat < DIRECTED_BEATS; beat++) adapt_stim[beat] = '0;
endfunction

function automatic void directed_put(int element, int position, int i_value, int q_value);
  int slot = position % (2 * DIRECTED_BEATS);
  if (slot < 0) slot += 2 * DIRECTED_BEATS;
  adapt_stim[slot/2][64*element+32*(slot%2)+:32] = {16'(q_value), 16'(i_value)};
endfunction

// (i, q) pairs at consecutive positions from first on
function automatic void directed_fill(int element, int first, int pairs[$]);
  for (int n = 0; n < pairs.size() / 2; n++)
    directed_put(element, first + n, pairs[2*n], pairs[2*n+1]);
endfunction

// ROUNDING TIES AT THE EDGE OF THE 16-BIT RANGE
task automatic round_floor_pattern(bit saturating);
  // element 0 through w = (256, 1) and a final shift of 1
  int combiner_ties[$] = '{
      -256, -1, -256, 0, 256, -3, 1, -256, -255, -255, -1, 255, -1, 253, 3, 5,
      255, -1, -1, -256, 0, 0, 128, -1, -128, 1, 256, -5, -256, 1, 0, -256
  };

  // element 9 calibrated by (16384, 8192), seen through a unit weight
  int ingest_ties[$] = '{
      -32768, 1, 32767, 1, -32768, -1, -1, -32768, 1, 1, -32768, 0, 32767, 0, 0, 0
  };

  directed_clear();
  directed_fill(0, 0, combiner_ties);
  directed_fill(9, 0, ingest_ties);
  if (saturating) begin
    directed_put(0, 2, 256, -1);
    directed_put(0, 5, -256, -3);
    directed_put(0, 10, -256, -2);
    directed_put(0, 11, 2, -256);
    directed_put(0, 13, 1, 256);
    directed_put(9, 8, -32768, 3);
    directed_put(9, 9, 32767, -1);
    directed_put(9, 10, -32768, 2);
    directed_put(9, 11, -3, -32768);
  end
endtask

// Two taps whose partial sums only meet the tie in the adder tree. Element 5
// has TTD 3 and tap 2, so its sample sits 5 positions ahead of the output.
task automatic round_floor_tree_pattern(bit saturating);
  int early[$] = '{-128, 0, 128, -1, -128, 1};
  int late[$] = '{-128, -1, 128, -2, -128, -2};
  directed_clear();
  directed_fill(5, -5, early);
  directed_fill(12, 0, late);
  if (saturating) begin
    directed_put(5, 3 - 5, 128, -1);
    directed_put(12, 3, 128, 0);
    directed_put(5, 4 - 5, -128, -1);
    directed_put(12, 4, -128, -2);
  end
endtask

task automatic round_floor_status();
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_ELEM_SAT);
endtask

task automatic test_round_floor();
  source_kind = SRC_FILE;
  gap_permille = 0;
  mismatch_permille = 0;
  round_floor_pattern(1'b0);

  // beam 0 single tap, beam 1 unit gain on element 9
  wr(beam_addr(0, AYB_BEAM_SHADOW_W), {16'sd1, 16'sd256});
  wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), {18'h0, 6'd1, 2'b00, 6'd0});
  wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'(4 * 36)), {16'sd0, 16'sd1});
  wr(beam_addr(1, AYB_BEAM_SHADOW_SCALE), 32'h0);
  wr(elem_addr(9, AYB_ELEM_CAL), {16'sd8192, 16'sd16384});
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    arm(b, 64'h0);
    enable_beam(b, 1'b1);
  end
  stream_on = 1'b1;

  // ties that round into range leave every flag clear
  tick(150);
  round_floor_status();

  // values just outside the range saturate and flag
  round_floor_pattern(1'b1);
  tick(100);
  round_floor_status();

  // back to ties only, clear the sticky bits
  round_floor_pattern(1'b0);
  tick(60);
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  wr(AYB_REG_ELEM_SAT, 32'hFFFF_FFFF);
  tick(60);
  round_floor_status();

  // same ties through two taps, exponent -1 and shift 0
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 22)), {16'sd1, 16'sd256});
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 48)), {16'sd1, 16'sd256});
  wr(beam_addr(0, AYB_BEAM_SHADOW_TTD_LO), 32'h0030_0000);
  wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), {18'h0, 6'd0, 2'b00, 6'h3F});
  round_floor_tree_pattern(1'b0);
  swap_soon(0);
  tick(120);
  round_floor_status();
  round_floor_tree_pattern(1'b1);
  tick(100);
  round_floor_status();
endtask

// BYTE STROBES ON THE SHADOW OF A MANUAL BEAM
task automatic test_scale_strobe();
  source_kind  = SRC_RANDOM;
  random_bits  = 9;
  gap_permille = 0;
  for (int b = 0; b < AYB_NUM_BEAM; b++)
  for (int i = 0; i < AYB_NUM_DOF; i++)
  wr(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)), random_weight(8));

  // beam 0 scale one byte at a time
  wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), 32'h0000_3F05, 4'b0001);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_SCALE));
  wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), 32'h0000_0A3F, 4'b0010);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_SCALE));
  wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), 32'hFFFF_FFFF, 4'b1100);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_SCALE));
  wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), 32'hFFFF_FFFF, 4'b0000);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_SCALE));

  // beam 1 with bits outside the fields set in the written byte
  wr(beam_addr(1, AYB_BEAM_SHADOW_SCALE), 32'h0000_07FE, 4'b0001);
  rd_only(beam_addr(1, AYB_BEAM_SHADOW_SCALE));
  wr(beam_addr(1, AYB_BEAM_SHADOW_SCALE), 32'h0000_C4FF, 4'b0010);
  rd_only(beam_addr(1, AYB_BEAM_SHADOW_SCALE));

  // TTD words
  wr(beam_addr(0, AYB_BEAM_SHADOW_TTD_LO), 32'h7654_3210);
  wr(beam_addr(0, AYB_BEAM_SHADOW_TTD_LO), 32'hFFFF_FFFF, 4'b0100);
  wr(beam_addr(0, AYB_BEAM_SHADOW_TTD_HI), 32'h0000_0000);
  wr(beam_addr(0, AYB_BEAM_SHADOW_TTD_HI), 32'hA5A5_A5A5, 4'b1001);
  wr(beam_addr(1, AYB_BEAM_SHADOW_TTD_LO), 32'h0123_4567);
  wr(beam_addr(1, AYB_BEAM_SHADOW_TTD_LO), 32'h0000_00F0, 4'b0001);
  wr(beam_addr(1, AYB_BEAM_SHADOW_TTD_HI), 32'hFEDC_BA98);
  wr(beam_addr(1, AYB_BEAM_SHADOW_TTD_HI), 32'h0011_2233, 4'b0110);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    rd_only(beam_addr(b, AYB_BEAM_SHADOW_TTD_LO));
    rd_only(beam_addr(b, AYB_BEAM_SHADOW_TTD_HI));
  end

  // weights with one byte of I or Q replaced
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 9)), 32'h0040_0040);
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 9)), 32'h0000_FF00, 4'b0010);
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 40)), 32'hFFC0_0020);
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 40)), 32'h0100_0000, 4'b1000);
  wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'(4 * 63)), 32'hFFE0_0030);
  wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'(4 * 63)), 32'h0011_0022, 4'b0101);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 9)));
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * 40)));
  rd_only(beam_addr(1, AYB_BEAM_SHADOW_W + 16'(4 * 63)));

  // merged sets go live
  for (int b = 0; b < AYB_NUM_BEAM; b++) enable_beam(b, 1'b1);
  stream_on = 1'b1;
  tick(20);
  arm(0, tb_count + 12);
  arm(1, tb_count + 15);
  wait_index(tb_count + 20);
  tick(100);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    rd_only(beam_addr(b, AYB_BEAM_LIVE_SCALE));
    rd_only(beam_addr(b, AYB_BEAM_LIVE_TTD_LO));
    rd_only(beam_addr(b, AYB_BEAM_LIVE_TTD_HI));
    rd_only(beam_addr(b, AYB_BEAM_SHADOW_SCALE));
  end
  rd_only(beam_addr(0, AYB_BEAM_LIVE_W + 16'(4 * 9)));
  rd_only(beam_addr(0, AYB_BEAM_LIVE_W + 16'(4 * 40)));
  rd_only(beam_addr(1, AYB_BEAM_LIVE_W + 16'(4 * 63)));

  // only SH written into the bank that came back from live
  for (int i = 0; i < AYB_NUM_DOF; i++)
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'(4 * i)), random_weight(8));
  wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), 32'h0000_0900, 4'b0010);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_SCALE));
  swap_soon(0);
  tick(100);
  rd_only(beam_addr(0, AYB_BEAM_LIVE_SCALE));
endtask
