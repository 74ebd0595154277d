Ayacucho-ABF verification plan
==============================

We verify the block at its ports against the *Ayacucho-ABF interface
specification*. One transaction-level model predicts every output beat and every
APB response from the port activity, and bound SystemVerilog checkers watch the
port rules while the simulation runs. The model and the top-level tests were
written from the specification, without reading the RTL. Where the two disagree,
the specification decides which one is fixed.

The top-level testbench drives stimulus only. It writes every port transaction to
a log with its cycle number, and the model replays that log afterwards. So a test
never carries an expected value of its own, and a new test needs no change to the
model as long as it stays within the modelled behaviour.

Top-level testbench
-------------------

The testbench (``dv/tb``) instantiates ``ayb_top`` with behavioural models of
everything around it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - model
     - behaviour
   * - array plant
     - plane waves from directions on the 4x4 grid, each a sum of tones spread over
       the band; every tone reaches every element with the exact phase of its true
       delay, so the delay holds across the whole band; complex Gaussian noise; an
       interferer above the 16-bit range drives the front end to full scale
   * - front-end lanes
     - per element gain and phase error, integer skew, rounding and saturation to
       16 bits; gaps (no valid) and partial beats (some valids) at set rates, with
       random payload on every beat that is not valid
   * - random source
     - full-range or reduced-range uniform samples, used where bit-exactness
       matters more than realism
   * - APB4 host
     - setup and access phases, any PSTRB and PPROT, unbounded wait states, PRDATA
       and PSLVERR captured; an access is abandoned when reset is asserted
   * - watchdog
     - ends a run as failed after ``+MAX_CYCLES`` clocks (400,000 by default) or
       an access without PREADY for 1,000 cycles

Inputs change just after the rising edge and every port is logged at the falling
edge, so a logged value is the one that the block samples. Cycle c in the log is
the clock period that ends at the edge where the block samples the value.

The build uses ``--x-assign unique --x-initial unique`` and every run uses
``+verilator+rand+reset+2`` with a fixed seed, so the block starts from random
state. Stimulus comes from the testbench's own generator seeded by ``+SEED``, so a
seed gives the same stimulus on any simulator.

Running
~~~~~~~

``make test-top`` builds the testbench once in ``$(BUILD)/tb``, runs every entry
of ``TB_TESTS`` in ``dv/tb/tests.mk`` and checks all logs with
``dv/model/check_stream.py``. A run fails when the simulation ends with an error
(an assertion, the watchdog, a testbench error), when its log has no end record,
or when the model finds a mismatch or compares nothing. The target exits non-zero
if any run fails. One run by hand::

    build/tb/obj/ayb_tb +TEST=swap_manual +SEED=2 +LOG=build/tb/swap_manual_2.log \
        +verilator+rand+reset+2 +verilator+seed+2
    python3 dv/model/check_stream.py -v build/tb/swap_manual_2.log

Port log
~~~~~~~~

One record per line, fields separated by spaces, numbers in hexadecimal unless
marked decimal.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - record
     - fields
     - written
   * - ``T``
     - test name, seed (decimal)
     - once, first line
   * - ``S``
     - cycle, ``rst_n`` (decimal)
     - in the first cycle and whenever ``rst_n`` changes
   * - ``L``
     - cycle, ``elem_valid`` (4 digits), ``elem_data`` (256 digits)
     - every cycle in which any lane valid is high
   * - ``A``
     - completing cycle, setup cycle, ``R`` or ``W``, ``paddr``, ``pwdata``,
       ``pstrb``, ``pprot``, ``pslverr``, ``prdata``, ``irq`` (cycles and single
       bits decimal)
     - every cycle with PSEL, PENABLE and PREADY high
   * - ``O``
     - cycle, beam (decimal), ``tdata`` (16 digits), ``tuser``
     - every cycle in which that beam's ``tvalid`` is high
   * - ``M``
     - free text
     - a figure measured by the testbench
   * - ``X``
     - free text
     - a testbench error, which fails the run
   * - ``E``
     - cycle
     - once, when the run ends normally

Streaming model
---------------

``dv/model/ayb_model/stream.py`` replays a log cycle by cycle. A cycle is in
reset when ``rst_n`` was low in it or in one of the two cycles before. Within a
cycle the model first applies the APB access that completes in it and then the
lane beat, so a setting written in cycle c acts on the beat of cycle c. It
predicts:

* calibration, alignment, per-beam TTD, the combiner sum and the final shift with
  convergent rounding and saturation, bit for bit, for both lanes of both beams;
* the sample counter, counter presets, manual arms with the modular compare, late
  swaps, and the bank of every sample, including swaps at odd indices;
* shadow writes landing in the bank that goes live (completed up to one cycle
  after the swap beat) or in the new shadow, and an error if a write to the new
  shadow completes before the ninth cycle after the swap beat;
* an output for every valid beat of an enabled beam exactly 18 cycles later, none
  for beats whose output would come after a reset, and none without a beat;
* PSLVERR and read data of every register the streaming path depends on, the
  sticky status bits and ``irq``.

Some register fields change a few cycles after the port event that causes them,
and the specification does not fix that delay. The model compares them only
outside a window.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - field
     - compared
   * - INT_STATUS and ELEM_SAT bits, ``irq``
     - from 24 cycles after the event; a clear within 24 cycles of an event leaves
       the bit open until the next event
   * - BEAM_STATUS.LIVE and ARMED, LIVE and SHADOW registers
     - except in the 3 cycles after a swap beat
   * - BEAM_STATUS.SHADOW_BUSY
     - except from the swap beat to 10 cycles after it
   * - BEAM_STATUS.COMMIT_BUSY
     - not until a read has shown it clear after a commit
   * - COUNTER_LO
     - against the counter of the completing cycle and of the three cycles before;
       the lag found is printed
   * - engine registers and engine INT_STATUS bits
     - only while RUN and SINGLE have never been written; afterwards only PSLVERR,
       and the read is counted as not modelled

Each run prints ``N passed, N failed``, the figures it measured and the cover
points it hit. A mismatch prints a short case with the beat, its positions and
index, the bank tags, the expected and the seen values.

Adding a test
~~~~~~~~~~~~~

A test is a task in ``dv/tb/ayb_tb_tests.svh``, a line in ``run_test`` and one
``name:seed`` entry per seed in ``TB_TESTS``. It uses the helpers of the
testbench (``wr``, ``rd``, ``arm``, ``load_shadow``, ``wait_index`` and the
stream controls) and checks nothing itself except its own progress, such as a
poll that must end. Anything it measures goes to the log with ``measure``.

Adaptive tests use the same testbench and log. Their expected weights come from
the adaptive model (``ayb_model.lcmv`` with ``fparith``, ``cov`` and
``solver``), which reads the same records. The streaming model leaves the engine
registers open once the engine has been started, and it does not know the
contents that the engine writes into an adaptive beam's shadow. An adaptive test
therefore checks its beam output with the adaptive model or keeps that beam
disabled.

Checkers
--------

``dv/checkers/ayb_port_chk.sv`` is bound to ``ayb_top`` and sees only the ports.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - property
     - rule
   * - ``a_latency``
     - each ``tvalid`` equals the valid-beat pattern 18 cycles earlier, masked by
       the beam enable that the APB port wrote, and is low for beats that a reset
       cut off
   * - ``a_zero_idle``
     - ``tdata`` and ``tuser`` are zero while ``tvalid`` is low
   * - ``a_bank_change``
     - for a beam that has not been made adaptive, the ``tuser`` bank bit changes
       at most once per beat and only after an accepted arm that is at least 18
       cycles old
   * - ``a_reset_quiet``
     - PREADY, ``irq`` and both ``tvalid`` are low while the block is in reset,
       including the cycle between the two release edges
   * - ``a_wait_bound``
     - no access waits more than 410 cycles
   * - ``a_setup_access``, ``a_enable_select``, ``a_stable_wait``,
       ``a_enable_drop``, ``a_read_strobe``
     - the APB4 host rules (checks the host model)

Test list
---------

.. list-table::
   :header-rows: 1
   :widths: 18 8 50 24

   * - test
     - seeds
     - stimulus
     - measured
   * - ``regs_basic``
     - 1
     - ID, VERSION and reset values of the global, element and beam registers;
       PSLVERR on unmapped addresses and read-only registers; PPROT; PSTRB on CAL,
       a weight and LOADING; PSTRB 0000; partial strobes on command registers;
       range limits of WIN_INTERVAL, SWAP_OFFSET, CFG_K and COUNTER_LO;
       read-back of RW registers; irq with every enable and no status
     - wait states
   * - ``random_config``
     - 1 to 4
     - random calibration, alignment 0 to 63, TTD, weights, exponent and shift on
       both beams, random gap rate, then changes of every kind while streaming
     - latency, gap rate
   * - ``delay_max``
     - 1
     - alignment 63 and TTD 15 from the first beat after reset, with and without
       gaps, then a change of every alignment while streaming
     - latency
   * - ``swap_manual``
     - 1, 2
     - swaps at even and odd indices, a late arm, re-arm to an earlier and to a
       later index, an arm completing in the cycle the swap is decided and one
       cycle earlier, a counter preset skipping an armed index
     - latency, arm timing
   * - ``beam_reconfig``
     - 1
     - beam 0 streams plant data while beam 1 is disabled, reloaded, armed and
       enabled again six times
     - latency
   * - ``saturation``
     - 1
     - full-scale interferer with calibration gain near 1.9 on 12 elements, a beam
       with a small final shift; ELEM_SAT, INT_STATUS and irq, their clears
     - latency
   * - ``gaps_mismatch``
     - 1, 2
     - plant data with front-end errors and skew compensated by alignment, gaps
       and partial beats, LANE_MISMATCH and its clear, long gap bursts
     - latency
   * - ``reset_traffic``
     - 1
     - three resets in mid-traffic, each asserted inside an APB access phase; a
       read whose access phase is the first cycle out of reset, with a valid beat
       in that cycle; reset values afterwards
     - counter read lag
   * - ``shift_release``
     - 1
     - SHADOW_SCALE written so that it completes 1 to 4 cycles after the swap beat,
       at even and odd swap indices, with the final shift moving far up or down
     - completion cycle and wait states
   * - ``counter_wrap``
     - 1
     - counter preset to 2^48 - 512, swaps just before and just after the wrap,
       COUNTER_LO and COUNTER_HI read-back
     - counter read lag
   * - ``adaptive_rules``
     - 1
     - setting ADAPTIVE cancels an arm; shadow writes and arms of an adaptive beam
       refused; ownership returned on clearing ADAPTIVE; commit refused with
       unequal TTD and accepted with equal TTD; ADAPTIVE set after the commit
     - polls until COMMIT_BUSY clears

Cover points
~~~~~~~~~~~~

The model counts these over every run and ``check_stream.py`` lists any that no
run hit:

* swaps at an even index, at an odd index, late, and on a disabled beam;
* a re-arm while armed, an arm completing in the cycle its beam swaps, a counter
  preset while armed, and the counter wrapping;
* alignment 63, TTD 15, a final shift below 0 and above 47;
* ingest and output saturation, gaps and partial beats;
* a reset with beats in flight, an access and a valid beat in the first cycle out
  of reset;
* a shadow write landing in the bank that goes live, one held to the ninth cycle
  after the swap, and one refused for an adaptive beam;
* an arm refused and an arm cancelled by ADAPTIVE, a commit refused and accepted;
* an enable change while streaming, a partial PSTRB, an unprivileged write and a
  status clear.

Results
-------

We ran ``make test-top`` on the RTL as it stood when this plan was written. The
build takes about 4 minutes on 2 cores and the 16 runs with their checks take
well under a minute.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - 11 of 16 pass. The runs ``random_config`` 2 to 4, ``swap_manual`` 2 and
       ``gaps_mismatch`` 2 stop at the first clock edge on a register-file
       checker (``a_irq_in_reset``), before any stimulus
   * - latency
     - 18 clocks for every output beat of every passing run, with gaps, swaps,
       resets and every delay setting
   * - shadow write after a swap
     - a write completing one cycle after the swap beat lands in the bank that
       goes live; later writes complete exactly at the swap beat + 9
   * - counter read
     - COUNTER_LO returns the counter of the cycle before the completing cycle
   * - commit with the engine idle
     - COMMIT_BUSY was seen clear after 129 polls of BEAM_STATUS
   * - cover points
     - 29 of 30 hit; a final shift below 0 is reached only by the
       ``random_config`` seeds that stopped early
