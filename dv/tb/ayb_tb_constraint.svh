// CONSTRAINT CHECK OF THE SOLVED RESULT
// Beam 0 is configured by hand from reset and solves one SINGLE window alone,
// while beam 1 stays manual and disabled. The lane data are written into the
// file source here, and the stream starts only after the SINGLE write, so the
// first valid beat is the start beat. The quiescent set is random, so a
// fallback shows in the live bank. The checker's model gives every cause and
// weight.

localparam int CHECK_SHIFT = 20;  // committed output shift
localparam int CHECK_QUIESCENT_EXP = 4;  // Eq drawn from -4..4
localparam int CHECK_DATA_LIMIT = 1500;  // random lane samples in -1500..1500
localparam logic [31:0] CHECK_LOADING_DEPENDENT = 32'h0001_0000;
localparam logic [31:0] CHECK_LOADING_LOW = 32'h0000_0001;
localparam int CHECK_PULSE_SNAPSHOT = 100;
localparam int CHECK_PULSE_ELEMENT = 6;
localparam int CHECK_PULSE_I = 20;

task automatic check_write(logic [15:0] addr, logic [31:0] data);
  bit err;
  wr_status(addr, data, err);
  if (err) fail($sformatf("configuration write 0x%04h = 0x%08h refused", addr, data));
endtask

// K, the given columns and responses, random quiescent weights, Eq and the shift
task automatic check_config(int beam, int num_cons, logic [31:0] columns[AYB_MAX_CONS][AYB_NUM_DOF],
                            logic [31:0] responses[AYB_MAX_CONS]);
  int exponent = rng.range(-CHECK_QUIESCENT_EXP, CHECK_QUIESCENT_EXP);
  check_write(beam_addr(beam, AYB_BEAM_CFG_K), 32'(num_cons));
  for (int k = 0; k < num_cons; k++)
    for (int i = 0; i < AYB_NUM_DOF; i++)
      check_write(beam_addr(beam, AYB_BEAM_CFG_C + 16'(256 * k + 4 * i)), columns[k][i]);
  for (int k = 0; k < num_cons; k++)
    check_write(beam_addr(beam, AYB_BEAM_CFG_F + 16'(4 * k)), responses[k]);
  for (int i = 0; i < AYB_NUM_DOF; i++)
    check_write(beam_addr(beam, AYB_BEAM_CFG_QW + 16'(4 * i)), rng.bits32());
  check_write(beam_addr(beam, AYB_BEAM_CFG_SCALE), {18'h0, 6'(CHECK_SHIFT), 2'b00, 6'(exponent)});
  adapt_commit(beam);
  adapt_wait_commit(beam);
  measure($sformatf("beam %0d committed with K = %0d, SH = %0d, Eq = %0d", beam, num_cons,
                    CHECK_SHIFT, exponent));
endtask

// SINGLE with the lanes quiet, then the stream from the file source
task automatic check_single();
  wr(AYB_REG_INT_STATUS, 32'hFFFF_FFFF);
  wr(AYB_REG_ENGINE_CTRL, 32'h1 << AYB_ENG_SINGLE_BIT);
  source_kind = SRC_FILE;
  gap_permille = 0;
  mismatch_permille = 0;
  stream_on = 1'b1;
  measure($sformatf("SINGLE taken in cycle %0d with no beat since reset", apb_done_cycle - 1));
endtask

// solve, automatic swap, then the live bank and the status
task automatic check_collect();
  logic [31:0] status;
  adapt_wait_solve();
  adapt_collect(2'b01);
  rd(AYB_REG_SOLVE_STATUS, status);
  measure($sformatf("SOLVE_STATUS 0x%08h, beam 0 cause %0d", status,
                    status[AYB_SOL_ST_BEAM0_CAUSE_LSB+:4]));
  tick(200);
  rd_only(AYB_REG_INT_STATUS);
endtask

// DEPENDENT CONSTRAINT COLUMNS
// Beam 0 commits K = 2 with two equal columns and two different responses, so
// no weight vector can meet both constraints. Every lane sample is random in
// -1500..1500.
task automatic test_adapt_dependent();
  logic [31:0] columns[AYB_MAX_CONS][AYB_NUM_DOF];
  logic [31:0] responses[AYB_MAX_CONS];
  max_cycles = 60000;
  for (int i = 0; i < AYB_NUM_DOF; i++) begin
    columns[0][i] = rng.bits32();
    columns[1][i] = columns[0][i];
  end
  responses[0] = rng.bits32();
  do responses[1] = rng.bits32(); while (responses[1] == responses[0]);
  check_config(0, 2, columns, responses);
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h3);
  wr(AYB_REG_LOADING, CHECK_LOADING_DEPENDENT);

  adapt_beats = ADAPT_MAX_BEATS;
  for (int beat = 0; beat < adapt_beats; beat++)
    for (int slot = 0; slot < 2 * AYB_NUM_ELEM; slot++)
      adapt_stim[beat][32*slot+:32] = {
        16'(data_rng.range(-CHECK_DATA_LIMIT, CHECK_DATA_LIMIT)),
        16'(data_rng.range(-CHECK_DATA_LIMIT, CHECK_DATA_LIMIT))
      };
  check_single();
  check_collect();
endtask

// WINDOW OF ONE SAMPLE
// Every lane sample of the window is zero except (20, 0) on lane 0 of element
// 6 in the beat of snapshot 100, and the loading is the smallest non-zero one,
// so the loaded covariance is nearly singular and its entries are tiny.
task automatic test_adapt_low_power();
  logic [31:0] columns[AYB_MAX_CONS][AYB_NUM_DOF];
  logic [31:0] responses[AYB_MAX_CONS];
  int num_cons = rng.range(1, AYB_MAX_CONS);
  int pulse;
  max_cycles = 60000;
  for (int k = 0; k < AYB_MAX_CONS; k++) begin
    for (int i = 0; i < AYB_NUM_DOF; i++) columns[k][i] = rng.bits32();
    responses[k] = rng.bits32();
  end
  check_config(0, num_cons, columns, responses);
  wr(beam_addr(0, AYB_BEAM_CTRL), 32'h3);
  wr(AYB_REG_LOADING, CHECK_LOADING_LOW);

  // the first beat of the stream is the start beat
  adapt_beats = ADAPT_MAX_BEATS;
  for (int beat = 0; beat < adapt_beats; beat++) adapt_stim[beat] = '0;
  pulse = int'((plant_time / 2 + longint'(AYB_SNAP_PERIOD * CHECK_PULSE_SNAPSHOT)) %
               longint'(adapt_beats));
  adapt_stim[pulse][64*CHECK_PULSE_ELEMENT+:32] = {16'h0, 16'(CHECK_PULSE_I)};
  measure($sformatf("element %0d lane 0 of stimulus beat %0d is (%0d, 0), every other sample 0",
                    CHECK_PULSE_ELEMENT, pulse, CHECK_PULSE_I));
  check_single();
  check_collect();
endtask

task automatic run_constraint_test(string name, output bit known);
  known = 1'b1;
  case (name)
    "adapt_dependent": test_adapt_dependent();
    "adapt_low_power": test_adapt_low_power();
    default: known = 1'b0;
  endcase
endtask
