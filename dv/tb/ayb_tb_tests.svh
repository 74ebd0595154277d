// REGISTER BASICS
task automatic test_regs_basic();
  logic [15:0] unmapped[$] = '{
      16'h0040,
      16'h00FC,
      16'h0180,
      16'h0FFC,
      16'h101C,
      16'h102C,
      16'h1044,
      16'h105C + 16'h4,
      16'h1800,
      16'h201C,
      16'h3000,
      16'hFFFC
  };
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
      AYB_BEAM_LIVE_TTD_HI,
      AYB_BEAM_LIVE_W + 16'h8
  };

  // reset values
  for (int offset = 0; offset < 16'h40; offset += 4) rd_only(16'(offset));
  for (int e = 0; e < AYB_NUM_ELEM; e++) begin
    rd_only(elem_addr(e, AYB_ELEM_CAL));
    rd_only(elem_addr(e, AYB_ELEM_ALIGN));
  end
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    for (int offset = 0; offset <= 'h28; offset += 4)
    if (offset != 'h1C) rd_only(beam_addr(b, 16'(offset)));
    for (int offset = 'h30; offset <= 'h5C; offset += 4)
    if (offset < 'h44 || offset >= 'h50) rd_only(beam_addr(b, 16'(offset)));
    for (int i = 0; i < AYB_NUM_DOF; i += 9) begin
      rd_only(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)));
      rd_only(beam_addr(b, AYB_BEAM_LIVE_W + 16'(4 * i)));
    end
  end

  // unmapped and read-only
  foreach (unmapped[n]) begin
    rd_only(unmapped[n]);
    wr(unmapped[n], rng.bits32());
  end
  foreach (read_only[n]) begin
    wr(read_only[n], rng.bits32());
    rd_only(read_only[n]);
  end
  foreach (beam_read_only[n]) begin
    wr(beam_addr(n % 2, beam_read_only[n]), rng.bits32());
    rd_only(beam_addr(n % 2, beam_read_only[n]));
  end

  // address bits 1:0 are ignored
  rd_only(16'h0002);
  wr(elem_addr(3, AYB_ELEM_CAL) + 16'h1, 32'h1234_5678);
  rd_only(elem_addr(3, AYB_ELEM_CAL));

  // PPROT
  wr(elem_addr(2, AYB_ELEM_CAL), 32'h0BAD_0BAD, 4'hF, 3'b000);
  rd_only(elem_addr(2, AYB_ELEM_CAL));
  wr(elem_addr(2, AYB_ELEM_CAL), 32'h0123_4567, 4'hF, 3'b110);
  rd_only(elem_addr(2, AYB_ELEM_CAL), 3'b000);
  wr(elem_addr(2, AYB_ELEM_CAL), 32'h2222_1111, 4'hF, 3'b111);
  rd_only(elem_addr(2, AYB_ELEM_CAL), 3'b110);
  wr(AYB_REG_INT_ENABLE, 32'h1, 4'hF, 3'b010);
  rd_only(AYB_REG_INT_ENABLE, 3'b101);

  // PSTRB on flop registers
  for (int strb = 0; strb < 16; strb++) begin
    wr(elem_addr(5, AYB_ELEM_CAL), rng.bits32(), 4'(strb));
    rd_only(elem_addr(5, AYB_ELEM_CAL));
  end
  wr(beam_addr(0, AYB_BEAM_SHADOW_W + 16'h10), rng.bits32(), 4'b0110);
  rd_only(beam_addr(0, AYB_BEAM_SHADOW_W + 16'h10));
  wr(AYB_REG_LOADING, rng.bits32(), 4'b1001);
  rd_only(AYB_REG_LOADING);
  wr(AYB_REG_INT_ENABLE, 32'hFFFF_FFFF, 4'b0000);
  rd_only(AYB_REG_INT_ENABLE);

  // command registers refuse a partial strobe
  wr(AYB_REG_COUNTER_LO, 32'h100, 4'b0011);
  wr(AYB_REG_ENGINE_CTRL, 32'h0, 4'b0001);
  wr(beam_addr(0, AYB_BEAM_ARM_LO), 32'h40, 4'b0001);
  wr(beam_addr(1, AYB_BEAM_CFG_COMMIT), 32'h1, 4'b1000);
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  rd_only(beam_addr(1, AYB_BEAM_STATUS));

  // out-of-range values
  wr(AYB_REG_WIN_INTERVAL, 32'd269);
  rd_only(AYB_REG_WIN_INTERVAL);
  wr(AYB_REG_WIN_INTERVAL, 32'd270);
  rd_only(AYB_REG_WIN_INTERVAL);
  wr(AYB_REG_WIN_INTERVAL, 32'd1023);
  rd_only(AYB_REG_WIN_INTERVAL);
  wr(AYB_REG_SWAP_OFFSET, 32'd28801);
  rd_only(AYB_REG_SWAP_OFFSET);
  wr(AYB_REG_SWAP_OFFSET, 32'd0);
  rd_only(AYB_REG_SWAP_OFFSET);
  wr(AYB_REG_SWAP_OFFSET, 32'd28800);
  wr(beam_addr(0, AYB_BEAM_CFG_K), 32'd0);
  wr(beam_addr(1, AYB_BEAM_CFG_K), 32'd5);
  wr(beam_addr(1, AYB_BEAM_CFG_K), 32'd4);
  rd_only(beam_addr(0, AYB_BEAM_CFG_K));
  rd_only(beam_addr(1, AYB_BEAM_CFG_K));
  wr(AYB_REG_COUNTER_LO, 32'h0000_0101);
  rd_only(AYB_REG_COUNTER_LO);

  // read-back of RW registers
  repeat (3) begin
    wr(AYB_REG_INT_ENABLE, rng.bits32());
    rd_only(AYB_REG_INT_ENABLE);
    wr(AYB_REG_LOADING, rng.bits32());
    rd_only(AYB_REG_LOADING);
    for (int b = 0; b < AYB_NUM_BEAM; b++) begin
      wr(beam_addr(b, AYB_BEAM_ARM_HI), rng.bits32());
      wr(beam_addr(b, AYB_BEAM_SHADOW_SCALE), rng.bits32());
      wr(beam_addr(b, AYB_BEAM_SHADOW_TTD_LO), rng.bits32());
      wr(beam_addr(b, AYB_BEAM_SHADOW_TTD_HI), rng.bits32());
      wr(beam_addr(b, AYB_BEAM_CFG_SCALE), rng.bits32());
      wr(beam_addr(b, AYB_BEAM_CFG_TTD_LO), rng.bits32());
      wr(beam_addr(b, AYB_BEAM_CFG_F + 16'(4 * rng.range(0, 3))), rng.bits32());
      for (int offset = 'h08; offset <= 'h5C; offset += 4)
      if (offset != 'h1C && offset != 'h2C && (offset < 'h44 || offset >= 'h50))
        rd_only(beam_addr(b, 16'(offset)));
    end
    wr(AYB_REG_COUNTER_HI, rng.bits32());
    rd_only(AYB_REG_COUNTER_HI);
    wr(elem_addr(rng.range(0, 15), AYB_ELEM_ALIGN), rng.bits32());
    for (int e = 0; e < AYB_NUM_ELEM; e++) rd_only(elem_addr(e, AYB_ELEM_ALIGN));
  end

  // status clears with nothing set, irq with every enable
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  wr(AYB_REG_ELEM_SAT, 32'hFFFF_FFFF);
  wr(AYB_REG_INT_ENABLE, 32'hFFFF_FFFF);
  rd_only(AYB_REG_INT_STATUS);
  rd_only(AYB_REG_ELEM_SAT);
endtask

// RANDOM CONFIGURATIONS
task automatic random_final_shift(output int final_shift);
  int pick = rng.range(0, 99);
  if (pick < 70) final_shift = rng.range(17, 24);
  else if (pick < 80) final_shift = rng.range(0, 8);
  else if (pick < 90) final_shift = rng.range(40, 47);
  else final_shift = rng.chance(500) ? rng.range(-40, -1) : rng.range(48, 90);
endtask

task automatic test_random_config();
  int final_shift;
  source_kind  = SRC_RANDOM;
  random_bits  = 16;
  gap_permille = rng.range(0, 300);
  measure($sformatf("gap rate %0d per mille", gap_permille));
  random_ingest(63);
  for (int b = 0; b < AYB_NUM_BEAM; b++) load_shadow(b, 16, rng.range(18, 22), 1'b1);
  stream_on = 1'b1;
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    swap_soon(b, rng.range(1, 8));
    enable_beam(b, 1'b1);
  end
  repeat (8) begin
    int beam = rng.range(0, 1);
    case (rng.range(
        0, 4
    ))
      0: begin
        random_final_shift(final_shift);
        load_shadow(beam, rng.range(2, 16), final_shift, 1'b1);
        arm(beam, tb_count + 64'(2 * rng.range(0, 40) + rng.range(0, 1)));
      end
      1: begin
        int e = rng.range(0, 15);
        wr(elem_addr(e, AYB_ELEM_ALIGN), 32'(rng.range(0, 63)));
        wr(elem_addr(rng.range(0, 15), AYB_ELEM_CAL), rng.bits32());
      end
      2: begin
        enable_beam(beam, 1'b0);
        tick(rng.range(1, 30));
        enable_beam(beam, 1'b1);
      end
      3: begin
        load_shadow(beam, 16, rng.range(18, 22), 1'b1);
        arm(beam, tb_count + 64'(rng.range(1, 9)));
      end
      default: random_ingest(63);
    endcase
    tick(rng.range(20, 200));
  end

  // final shifts outside 0..47 act as the limits
  load_shadow(0, 16, rng.range(-40, -1), 1'b1);
  load_shadow(1, 16, rng.range(48, 90), 1'b1);
  arm(0, tb_count + 8);
  arm(1, tb_count + 9);
  tick(150);
endtask

// LONGEST DELAYS
task automatic test_delay_max();
  source_kind = SRC_RANDOM;
  random_bits = 14;
  for (int e = 0; e < AYB_NUM_ELEM; e++)
    wr(elem_addr(e, AYB_ELEM_ALIGN), (e % 3 == 0) ? 32'd0 : 32'd63);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    for (int i = 0; i < AYB_NUM_DOF; i++)
    wr(beam_addr(b, AYB_BEAM_SHADOW_W + 16'(4 * i)), random_weight(12));
    wr(beam_addr(b, AYB_BEAM_SHADOW_SCALE), {18'h0, 6'd17, 8'h0});
    wr(beam_addr(b, AYB_BEAM_SHADOW_TTD_LO), (b != 0) ? 32'hF0F0_0FF0 : 32'hFFFF_FFFF);
    wr(beam_addr(b, AYB_BEAM_SHADOW_TTD_HI), (b != 0) ? 32'h0F0F_F00F : 32'hFFFF_FFFF);
    arm(b, 64'h0);
    enable_beam(b, 1'b1);
  end
  stream_on = 1'b1;
  tick(200);
  gap_permille = 300;
  tick(300);
  gap_permille = 0;
  for (int e = 0; e < AYB_NUM_ELEM; e++) wr(elem_addr(e, AYB_ELEM_ALIGN), 32'd63 - 32'(e));
  tick(200);
endtask

// MANUAL SWAPS
task automatic test_swap_manual();
  longint unsigned index, first;
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  random_ingest(20);
  for (int b = 0; b < AYB_NUM_BEAM; b++) begin
    load_shadow(b, 14, 18, 1'b1);
    enable_beam(b, 1'b1);
  end
  stream_on = 1'b1;

  // even and odd index
  for (int parity = 0; parity < 2; parity++) begin
    index = tb_count + 40 + 64'(parity);
    arm(0, index);
    arm(1, index + 2);
    wait_index(index + 4);
    load_shadow(0, 14, 19, 1'b1);
    load_shadow(1, 14, 19, 1'b1);
  end

  // late arm fires at the next beat
  index = tb_count - 10;
  arm(0, index);
  tick(20);
  load_shadow(0, 14, 20, 1'b1);

  // re-arm replaces a pending index, earlier and later
  first = tb_count + 300;
  arm(0, first);
  arm(0, tb_count + 61);
  tick(400);
  load_shadow(0, 14, 18, 1'b1);
  arm(0, tb_count + 40);
  arm(0, tb_count + 500);
  tick(150);
  wait_index(tb_count + 400);
  tick(10);

  // arm and swap of one beam in one cycle, and an arm one cycle earlier
  for (int variant = 0; variant < 4; variant++) begin
    load_shadow(1, 14, 18 + variant, 1'b1);
    index = tb_count + 81 + 64'(variant & 1);
    arm(1, index);
    wr(beam_addr(1, AYB_BEAM_ARM_HI), 32'(index >> 32));
    if (variant < 2) wait_index_before(index);
    else wait_index_before(index - 2);
    wr(beam_addr(1, AYB_BEAM_ARM_LO), 32'(index + 120));
    measure($sformatf(
            "arm variant %0d completes in cycle %0d, last beat cycle %0d",
            variant,
            apb_done_cycle,
            last_beat_cycle
            ));
    tick(150);
  end

  // a counter preset skips the armed index
  index = tb_count + 100;
  arm(0, index);
  wr(AYB_REG_COUNTER_HI, 32'(index >> 32));
  wr(AYB_REG_COUNTER_LO, 32'(index + 200) & 32'hFFFF_FFFE);
  tick(60);
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  rd_only(AYB_REG_INT_STATUS);
endtask

// SWAP OF A DISABLED BEAM, THEN AN ARM PENDING ACROSS ITS ENABLE
task automatic read_counter(output longint unsigned index);
  logic [31:0] low, high;
  rd(AYB_REG_COUNTER_LO, low);
  rd(AYB_REG_COUNTER_HI, high);
  index = {16'h0, high[15:0], low};
endtask

task automatic test_swap_disabled_arm();
  longint unsigned index;
  longint arm_cycle;
  longint taken;
  source_kind = SRC_RANDOM;
  random_bits = 15;
  gap_permille = 0;
  mismatch_permille = 0;
  random_ingest(20);
  load_shadow(1, 14, 18, 1'b1);
  stream_on = 1'b1;
  tick(10);

  // first swap while beam 1 is disabled
  read_counter(index);
  arm(1, index + 40);
  arm_cycle = apb_done_cycle;
  wait_index(index + 40);

  // part of the bank that came back from live
  wr(beam_addr(1, AYB_BEAM_SHADOW_SCALE), scale_for(17));
  for (int i = 0; i < 8; i++)
    wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'(4 * (8 * i + rng.range(0, 7)))), random_weight(14));
  if (cycle < arm_cycle + 50) tick(int'(arm_cycle + 50 - cycle));

  // second arm, odd on odd seeds, fires after the enable
  read_counter(index);
  index += (seed % 2 != 0) ? 64'd81 : 64'd80;
  arm(1, index);
  tick(20);
  enable_beam(1, 1'b1);
  if (index <= last_index + 2) fail("beam 1 enabled after its second swap beat");
  measure($sformatf("second swap %0d samples after the enable", index - last_index));
  wait_index(index + 2);
  tick(40);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));

  // a swap while disabled, then one on lane 1 of the first enabled beat
  enable_beam(1, 1'b0);
  arm(1, tb_count + 30);
  wait_index(tb_count + 40);
  meet_ref_last_beat();
  taken = cycle + 12;
  index = meet_index_at(taken) + 1;
  arm(1, index);
  meet_write(taken, beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  tick(40);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  rd_only(AYB_REG_INT_STATUS);
endtask

// ONE BEAM RECONFIGURED WHILE THE OTHER STREAMS
task automatic test_beam_reconfig();
  source_kind = SRC_PLANT;
  plant_scene(2, 1.5, 9000.0, 300.0);
  frontend.randomize_errors(rng, 0.1, 0.2, 0);
  gap_permille = 50;
  random_ingest(8);
  load_shadow(0, 15, 20, 1'b1);
  arm(0, 64'h0);
  enable_beam(0, 1'b1);
  stream_on = 1'b1;
  tick(50);
  repeat (6) begin
    enable_beam(1, 1'b0);
    load_shadow(1, rng.range(8, 16), rng.range(12, 22), 1'b1);
    arm(1, tb_count + 64'(rng.range(0, 40)));
    tick(rng.range(0, 40));
    enable_beam(1, 1'b1);
    tick(rng.range(20, 120));
    load_shadow(1, 16, rng.range(14, 22), 1'b1);
    arm(1, tb_count + 64'(rng.range(0, 40)));
    tick(rng.range(20, 120));
  end
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
endtask

// SATURATION
task automatic test_saturation();
  source_kind = SRC_PLANT;
  plant_scene(1, 0.7, 2000.0, 100.0);
  plant.add_source(0.6, -0.3, 0.7, 40000.0, 4, 0.9);
  gap_permille = 30;
  for (int e = 0; e < AYB_NUM_ELEM; e++)
    wr(elem_addr(e, AYB_ELEM_CAL), (e < 12) ? 32'h0000_7999 : 32'h0000_2000);
  load_shadow(0, 16, 6, 1'b1);
  load_shadow(1, 16, 22, 1'b1);
  arm(0, 64'h0);
  arm(1, 64'h0);
  enable_beam(0, 1'b1);
  enable_beam(1, 1'b1);
  wr(AYB_REG_INT_ENABLE, 32'h0000_000E);
  stream_on = 1'b1;
  tick(300);
  rd_only(AYB_REG_ELEM_SAT);
  rd_only(AYB_REG_INT_STATUS);
  wr(AYB_REG_ELEM_SAT, 32'h0000_00FF);
  wr(AYB_REG_INT_STATUS, 32'h0000_0006);
  rd_only(AYB_REG_ELEM_SAT);
  tick(100);
  rd_only(AYB_REG_ELEM_SAT);
  rd_only(AYB_REG_INT_STATUS);

  // quiet input, then clear everything
  for (int e = 0; e < AYB_NUM_ELEM; e++) wr(elem_addr(e, AYB_ELEM_CAL), 32'h0000_0400);
  load_shadow(0, 8, 30, 1'b0);
  arm(0, tb_count + 8);
  tick(100);
  wr(AYB_REG_ELEM_SAT, 32'hFFFF_FFFF);
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  tick(100);
  rd_only(AYB_REG_ELEM_SAT);
  rd_only(AYB_REG_INT_STATUS);
endtask

// VALID GAPS, LANE MISMATCH AND SKEW
task automatic test_gaps_mismatch();
  source_kind = SRC_PLANT;
  plant_scene(3, 1.0, 6000.0, 500.0);
  frontend.randomize_errors(rng, 0.15, 0.3, 7);
  for (int e = 0; e < AYB_NUM_ELEM; e++)
    wr(elem_addr(e, AYB_ELEM_ALIGN), 32'(7 - frontend.skew[e]));
  load_shadow(0, 15, 20, 1'b1, 3);
  load_shadow(1, 15, 20, 1'b0);
  arm(0, 64'h0);
  arm(1, 64'h0);
  enable_beam(0, 1'b1);
  enable_beam(1, 1'b1);
  gap_permille = 150;
  mismatch_permille = 50;
  stream_on = 1'b1;
  tick(600);
  rd_only(AYB_REG_INT_STATUS);
  mismatch_permille = 0;
  gap_permille = 400;
  wr(AYB_REG_INT_STATUS, 32'h1);
  tick(100);
  rd_only(AYB_REG_INT_STATUS);
  gap_permille = 900;
  tick(300);
  gap_permille = 0;
  tick(100);
endtask

// RESET IN MID-TRAFFIC
task automatic test_reset_traffic();
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  for (int round = 0; round < 3; round++) begin
    random_ingest(30);
    load_shadow(0, 14, 19, 1'b1);
    load_shadow(1, 14, 19, 1'b1);
    arm(0, 64'h0);
    arm(1, 64'h1);
    enable_beam(0, 1'b1);
    enable_beam(1, 1'b1);
    stream_on = 1'b1;
    tick(60 + 7 * round);

    // reset lands inside the access phase of a write
    fork
      wr(elem_addr(4, AYB_ELEM_CAL), 32'h1111_2222);
      begin
        tick(1);
        #(HALF_PERIOD / 3);
        repeat (round) #200;
        rst_n = 1'b0;
      end
    join
    tick(round + 1);
    rst_n <= 1'b1;
    tick(1);

    // the setup phase sits in the last reset cycle, the first access cycle is the first out of it
    rd_only(AYB_REG_ID);
    rd_only(elem_addr(4, AYB_ELEM_CAL));
    rd_only(beam_addr(0, AYB_BEAM_CTRL));
    rd_only(beam_addr(1, AYB_BEAM_STATUS));
    rd_only(AYB_REG_COUNTER_LO);
    rd_only(beam_addr(0, AYB_BEAM_LIVE_W));
    enable_beam(0, 1'b1);
    tick(40);
  end
  stream_on = 1'b0;
  tick(30);
endtask

// SHADOW WRITES IN THE FIRST CLOCKS AFTER A SWAP
task automatic test_shift_release();
  longint unsigned index;
  longint swap_cycle;
  int delay;
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 0;
  load_shadow(0, 15, 19, 1'b1);
  arm(0, 64'h0);
  enable_beam(0, 1'b1);
  stream_on = 1'b1;
  tick(40);
  for (int variant = 0; variant < 8; variant++) begin
    load_shadow(0, 15, (variant % 2 != 0) ? 10 : 24, 1'b1);
    index = tb_count + 60 + 64'(variant % 2);
    arm(0, index);
    wait_index_before(index);
    swap_cycle = cycle + 1;  // read before the edge updates it
    tick(variant / 2);
    wr(beam_addr(0, AYB_BEAM_SHADOW_SCALE), scale_for((variant % 2 != 0) ? 30 : 2));
    delay = int'(apb_done_cycle - swap_cycle);
    measure($sformatf(
            "shift write %0d completes at swap beat + %0d, %0d wait states",
            variant,
            delay,
            delay - 1 - variant / 2
            ));
    wr(beam_addr(0, AYB_BEAM_SHADOW_W), random_weight(16));
    wr(beam_addr(0, AYB_BEAM_SHADOW_TTD_LO), rng.bits32());
    tick(60);
  end
endtask

// SAMPLE COUNTER WRAP
task automatic test_counter_wrap();
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 100;
  load_shadow(0, 14, 19, 1'b1);
  load_shadow(1, 14, 19, 1'b1);
  enable_beam(0, 1'b1);
  enable_beam(1, 1'b1);
  wr(AYB_REG_COUNTER_HI, 32'h0000_FFFF);
  wr(AYB_REG_COUNTER_LO, 32'hFFFF_FE00);
  rd_only(AYB_REG_COUNTER_LO);
  rd_only(AYB_REG_COUNTER_HI);
  arm(0, 64'h6);
  arm(1, 64'hFFFF_FFFF_FFF3 + 64'(rng.range(0, 4)));
  stream_on = 1'b1;
  wait_index(64'h40);
  rd_only(AYB_REG_COUNTER_LO);
  rd_only(AYB_REG_COUNTER_HI);
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  rd_only(AYB_REG_INT_STATUS);
  load_shadow(0, 14, 21, 1'b1);
  arm(0, 64'hFFFF_FFFF_FFF0);
  tick(40);
  rd_only(AYB_REG_INT_STATUS);
endtask

// ADAPTIVE OWNERSHIP AND ARM RULES WITH THE ENGINE IDLE
task automatic test_adaptive_rules();
  logic [31:0] data;
  int polls;
  source_kind  = SRC_RANDOM;
  random_bits  = 15;
  gap_permille = 50;
  load_shadow(0, 14, 19, 1'b1);
  load_shadow(1, 14, 19, 1'b1);
  arm(0, 64'h0);
  arm(1, 64'h0);
  enable_beam(0, 1'b1);
  enable_beam(1, 1'b1);
  stream_on = 1'b1;
  tick(40);

  // setting ADAPTIVE cancels a pending arm
  load_shadow(1, 14, 21, 1'b1);
  arm(1, tb_count + 200);
  wr(beam_addr(1, AYB_BEAM_CTRL), 32'h3);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));

  // the engine owns the shadow
  wr(beam_addr(1, AYB_BEAM_SHADOW_SCALE), 32'h0000_0101);
  wr(beam_addr(1, AYB_BEAM_SHADOW_TTD_LO), 32'h1111_1111);
  wr(beam_addr(1, AYB_BEAM_SHADOW_TTD_HI), 32'h2222_2222);
  wr(beam_addr(1, AYB_BEAM_SHADOW_W + 16'h14), 32'h7FFF_7FFF);
  wr(beam_addr(1, AYB_BEAM_ARM_HI), 32'h0);
  wr(beam_addr(1, AYB_BEAM_ARM_LO), 32'(tb_count + 40));
  rd_only(beam_addr(1, AYB_BEAM_SHADOW_SCALE));
  rd_only(beam_addr(1, AYB_BEAM_SHADOW_TTD_LO));
  rd_only(beam_addr(1, AYB_BEAM_SHADOW_W + 16'h14));
  rd_only(beam_addr(1, AYB_BEAM_ARM_LO));
  tick(400);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  rd_only(AYB_REG_INT_STATUS);

  // clearing ADAPTIVE hands the shadow back
  wr(beam_addr(1, AYB_BEAM_CTRL), 32'h1);
  rd_only(beam_addr(1, AYB_BEAM_STATUS));
  wr(beam_addr(1, AYB_BEAM_SHADOW_SCALE), {18'h0, 6'd20, 8'h0});
  arm(1, tb_count + 10);
  tick(60);

  // commit needs equal TTD values, then ADAPTIVE may be set
  wr(beam_addr(0, AYB_BEAM_CFG_TTD_LO), 32'h0000_0010);
  wr(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  wr(beam_addr(0, AYB_BEAM_CFG_TTD_LO), 32'h5555_5555);
  wr(beam_addr(0, AYB_BEAM_CFG_TTD_HI), 32'h5555_5555);
  wr(beam_addr(0, AYB_BEAM_CFG_COMMIT), 32'h1);
  polls = 0;
  do begin
    rd(beam_addr(0, AYB_BEAM_STATUS), data);
    polls++;
  end while (data[AYB_BEAM_ST_COMMIT_BIT] && polls < 600);
  if (data[AYB_BEAM_ST_COMMIT_BIT]) fail("COMMIT_BUSY still set after 600 polls");
  measure($sformatf("commit with idle engine: COMMIT_BUSY seen clear after %0d polls", polls));
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h3);
  rd_only(beam_addr(0, AYB_BEAM_CTRL));
  rd_only(beam_addr(0, AYB_BEAM_STATUS));
  tick(30);
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h1);
  tick(30);
  rd_only(AYB_REG_INT_STATUS);
endtask

task automatic run_test(string name);
  case (name)
    "regs_basic": test_regs_basic();
    "random_config": test_random_config();
    "delay_max": test_delay_max();
    "swap_manual": test_swap_manual();
    "swap_disabled_arm": test_swap_disabled_arm();
    "beam_reconfig": test_beam_reconfig();
    "saturation": test_saturation();
    "gaps_mismatch": test_gaps_mismatch();
    "reset_traffic": test_reset_traffic();
    "shift_release": test_shift_release();
    "counter_wrap": test_counter_wrap();
    "adaptive_rules": test_adaptive_rules();
    "regs_map": test_regs_map();
    "regs_strobe": test_regs_strobe();
    "regs_refuse": test_regs_refuse();
    "regs_live": test_regs_live();
    "int_sources": test_int_sources();
    "int_engine": test_int_engine();
    "reset_alone": test_reset_alone();
    "reset_solve": test_reset_solve();
    "reset_first": test_reset_first();
    "abort_engine": test_abort_engine();
    "round_floor": test_round_floor();
    "scale_strobe": test_scale_strobe();
    "regs_strobe_qw": test_regs_strobe_ram(AYB_BEAM_CFG_QW, AYB_NUM_DOF);
    "regs_strobe_c": test_regs_strobe_ram(AYB_BEAM_CFG_C, AYB_MAX_CONS * AYB_NUM_DOF);
    "reset_solve_both": test_reset_solve_both();
    "reset_solve_beam1": test_reset_solve_beam1();
    "shadow_hold_two": test_shadow_hold_two();
    "meet_arm": test_meet_arm();
    "meet_preset": test_meet_preset();
    "meet_reset_hold": test_meet_reset_hold();
    "adapt_meet_end": test_adapt_meet_end();
    "adapt_meet_last": test_adapt_meet_last();
    "adapt_meet_write": test_adapt_meet_write();
    "adapt_meet_commit": test_adapt_meet_commit();
    "adapt_meet_engine": test_adapt_meet_engine();
    "adapt_meet_take": test_adapt_meet_take();
    "adapt_meet_done": test_adapt_meet_done();
    "adapt_meet_done_beam1": test_adapt_meet_done(1);
    "adapt_meet_point": test_adapt_meet_point();
    "adapt_meet_solve_end": test_adapt_meet_solve_end();
    "adapt_meet_solve_end_beam1": test_adapt_meet_solve_end(1);
    "adapt_clear_alone": test_adapt_clear_alone();
    "adapt_clear_both": test_adapt_clear_both();
    "adapt_clear_swap": test_adapt_clear_swap();
    "adapt_gap_clear": test_adapt_gap_clear();
    "adapt_gap_late": test_adapt_gap_late();
    default: begin
      bit known;
      run_adaptive_test(name, known);
      if (!known) run_meet_end_test(name, known);
      if (!known) run_control_test(name, known);
      if (!known) run_commit_test(name, known);
      if (!known) run_edges_test(name, known);
      if (!known) run_interval_test(name, known);
      if (!known) run_hold_test(name, known);
      if (!known) run_constraint_test(name, known);
      if (!known) run_abort_commit_test(name, known);
      if (!known) fail($sformatf("unknown test '%s'", name));
    end
  endcase
endtask
