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

``make test-top`` builds the testbench once in ``$(BUILD)/tb`` and hands every
entry of ``TB_TESTS`` in ``dv/tb/tests.mk`` to ``dv/tb/run_tests.py``, which runs
the simulations in parallel and checks the logs: the streaming tests together with
``dv/model/check_stream.py`` and each adaptive test (name ``adapt_*``) with
``dv/model/check_adaptive.py``. A run fails when the simulation ends with an error
(an assertion, the watchdog, a testbench error), when its log has no end record,
or when the model finds a mismatch or compares nothing. The target exits non-zero
if any run fails. One run by hand::

    build/tb/obj/ayb_tb +TEST=swap_manual +SEED=2 +LOG=build/tb/swap_manual_2.log \
        +verilator+rand+reset+2 +verilator+seed+2
    python3 dv/model/check_stream.py -v build/tb/swap_manual_2.log

``make test-soak``, which is not part of CI, runs every test of ``TB_TESTS``
whose stimulus depends on the seed (all but ``round_floor``) on ``SOAK_SEEDS``
seeds from ``SOAK_FIRST`` (20 from 1 by default) through the same runner and
checks, and fails if any run fails. Each log is checked on its own and deleted
when it passes, so the cover points are not counted over the set.
``SOAK_TESTS`` narrows the list.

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
reset when ``rst_n`` was low in it or in one of the two cycles before. An access
acts in the cycle t in which the block takes it, which is one cycle before it
completes, or two for a read of the weight bank or the configuration store.
Within a cycle the model first applies the access taken in it and then the lane
beat, so a setting written in cycle t acts on the beat of cycle t. It predicts:

* calibration, alignment, per-beam TTD, the combiner sum and the final shift with
  convergent rounding and saturation, bit for bit, for both lanes of both beams;
* the sample counter, counter presets, manual arms with the modular compare, late
  swaps, and the bank of every sample, including swaps at odd indices;
* shadow writes landing in the bank that goes live (taken up to one cycle
  after the swap beat) or in the new shadow, and an error if a write to the new
  shadow is taken before the ninth cycle after the swap beat;
* the cycle in which every access is taken, and so its wait states (see below);
* an output for every valid beat of an enabled beam exactly 18 cycles later, none
  for beats whose output would come after a reset, and none without a beat;
* PSLVERR and read data of every register the streaming path depends on, the
  sticky status bits and ``irq``.

Some register fields change a few cycles after the port event that causes them.
The model holds them to the cycles that the specification gives.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - field
     - compared
   * - INT_STATUS and ELEM_SAT bits, ``irq``
     - in every read, from the cycle in which *Interrupts* sets each bit (see
       *Exact cycles in the streaming model*)
   * - BEAM_STATUS.LIVE and ARMED, LIVE and SHADOW registers
     - in every read, with the old roles and ARMED still set in the cycle
       after the swap beat
   * - BEAM_STATUS.SHADOW_BUSY
     - in every read, high from 2 to 8 cycles after each swap beat
   * - BEAM_STATUS.COMMIT_BUSY
     - in every read after a commit taken before the engine has run; after a
       later commit, not until a read has shown it clear
   * - COUNTER_LO
     - against the index of a beat in the cycle before the read is taken
   * - engine registers and engine INT_STATUS bits
     - only while RUN and SINGLE have never been written; afterwards only PSLVERR,
       and the read is counted as not modelled

APB timing
~~~~~~~~~~

Every access is a check of its own. The model derives the cycle t in which it
was taken from the completing cycle and the address, and compares t with the
cycle that the specification gives for the access:

* a refused access, a register access and a read of the weight bank or of the
  configuration store in its first access cycle, so they complete after one or
  two wait states exactly;
* an accepted shadow write with a non-zero PSTRB in the first access cycle that
  is not held by a swap of the beam (cycles s + 2 to s + 8 for a swap beat in
  cycle s);
* a CFG_QW or CFG_C write in the first access cycle after the clear of the
  constraint RAMs (256 cycles out of reset);
* a CFG_QW or CFG_C read in the first access cycle after the clear and outside
  the copy of a commit of the beam (257 cycles from the copy start), or, once
  the engine has run, no more than 257 cycles after its first access cycle
  outside the clear, because the model does not know when a waiting commit
  starts and a read waits for one copy at most.

The port opens in the second cycle out of reset. For an access whose first
access cycle is the first cycle out of reset, both models apply these rules from
the second cycle, so a register access there has two wait states and a
weight-bank read three. A CFG_QW or CFG_C access in that cycle still waits for
the end of the clear, with no wait state added.

An access taken in a reset cycle is an error. The adaptive checker applies the
same rule to refused and register accesses and the bounds of the other classes,
because it does not model the shadow holds. Each run prints the range of wait
states of every class.

Results of a run
~~~~~~~~~~~~~~~~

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

The test files are included in the body of the class ``ayb_tb_tests``, which
extends the host class ``ayb_tb_host`` inside module ``ayb_tb``. Every task is
therefore a class method and compiles to a C++ function of its own, and it reads
and drives the module's signals, events and variables directly. A test file holds
tasks, functions, local parameters and variables that only tasks use. An
``always`` block, or a variable that one reads, is declared in ``ayb_tb.sv``
instead.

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
       the beam enable that the APB port wrote (from the cycle in which the write
       was taken), and is low for beats that a reset cut off
   * - ``a_zero_idle``
     - ``tdata`` and ``tuser`` are zero while ``tvalid`` is low
   * - ``a_bank_change``
     - for a beam that has not been made adaptive, the ``tuser`` bank bit changes
       at most once per beat and only after an accepted arm that was taken at
       least 18 cycles earlier
   * - ``a_reset_quiet``
     - PREADY, ``irq`` and both ``tvalid`` are low while the block is in reset,
       including the cycle between the two release edges
   * - ``a_no_ready_first_cycle``
     - PREADY is low in the first access cycle
   * - ``a_port_opens_late``
     - PREADY is low in the first two cycles out of reset, because no access
       is taken before the second
   * - ``a_response_quiet``
     - PSLVERR and PRDATA are zero in every cycle without PREADY
   * - ``a_wait_bound``
     - no access has more than 515 wait states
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
     - 1, 2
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
     - 1, 2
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
     - 1, 2
     - beam 0 streams plant data while beam 1 is disabled, reloaded, armed and
       enabled again six times
     - latency
   * - ``saturation``
     - 1, 2
     - full-scale interferer with calibration gain near 1.9 on 12 elements, a beam
       with a small final shift; ELEM_SAT, INT_STATUS and irq, their clears
     - latency
   * - ``gaps_mismatch``
     - 1, 2
     - plant data with front-end errors and skew compensated by alignment, gaps
       and partial beats, LANE_MISMATCH and its clear, long gap bursts
     - latency
   * - ``reset_traffic``
     - 1, 2
     - three resets in mid-traffic, each asserted inside an APB access phase; a
       read whose access phase is the first cycle out of reset, with a valid beat
       in that cycle; reset values afterwards
     - counter read lag
   * - ``shift_release``
     - 1, 2
     - SHADOW_SCALE written so that it completes 1 to 4 cycles after the swap beat,
       at even and odd swap indices, with the final shift moving far up or down
     - completion cycle and wait states
   * - ``counter_wrap``
     - 1, 2
     - counter preset to 2^48 - 512, swaps just before and just after the wrap,
       COUNTER_LO and COUNTER_HI read-back
     - counter read lag
   * - ``adaptive_rules``
     - 1, 2
     - setting ADAPTIVE cancels an arm; shadow writes and arms of an adaptive beam
       refused; ownership returned on clearing ADAPTIVE; commit refused with
       unequal TTD and accepted with equal TTD; ADAPTIVE set after the commit
     - polls until COMMIT_BUSY clears
   * - ``round_floor``
     - 1
     - rounding ties at the edge of the 16-bit range, whose floor lies outside
       it: one tap with final shift 1 (acc_re = -65537 gives -32768 with the sat
       bit low), two taps meeting the tie in the adder tree with E = -1, and
       calibration (16384, 8192) on (-32768, 1); then values just outside
       (32767.5, -32769, -32769.5) that saturate and flag; INT_STATUS and
       ELEM_SAT read after each phase and cleared in between
     -
   * - ``scale_strobe``
     - 1, 2
     - SHADOW_SCALE of a manual beam written one byte at a time (0x3F05 with
       PSTRB 0001, then 0x0A3F with 0010), bits outside the fields, PSTRB 1100
       and 0000; partial strobes on SHADOW_TTD_LO, SHADOW_TTD_HI and three
       SHADOW_W words; the merged sets swapped live and used by the output, read
       back through LIVE_SCALE, LIVE_TTD and LIVE_W
     -

Cover points
~~~~~~~~~~~~

The model counts these over every run and ``check_stream.py`` lists any that no
run hit:

* swaps at an even index, at an odd index, late, and on a disabled beam;
* a re-arm while armed, an arm completing in the cycle its beam swaps, a counter
  preset while armed, and the counter wrapping;
* alignment 63, TTD 15, a final shift below 0 and above 47;
* ingest and output saturation, gaps and partial beats;
* a reset with beats in flight, an access whose first access cycle is the first
  cycle out of reset, and a valid beat in that cycle;
* a shadow write landing in the bank that goes live, one held to the ninth cycle
  after the swap, and one refused for an adaptive beam;
* a CFG_QW or CFG_C access held behind the clear or a commit copy;
* an arm refused and an arm cancelled by ADAPTIVE, a commit refused and accepted;
* an enable change while streaming, a partial PSTRB, an unprivileged write, a
  status clear, and a clear in the clock of an event of its bit
  (``clear_in_event_clock``).

Results
-------

We ran ``make test-top TB_PAR=4 TB_JOBS=4`` on the RTL with the registered APB
response and the constant SOLVE_CYCLES, 53 runs, with the adaptive checker
following the specified solve status update. The build took about a minute and
the runs with their checks about 2 minutes on a shared machine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - 53 of 53 pass, none with a KNOWN check. ``random_config`` seed 4, which
       earlier stopped at the first clock edge in the bound PREADY reset check,
       passes since the bound checkers start their reset checks at the second
       clock in reset
   * - latency
     - 18 clocks for every output beat of every passing run, with gaps, swaps,
       resets and every delay setting
   * - APB timing
     - every access of every passing run taken in the cycle that the model
       predicts; 1 to 257 wait states seen (see the register results)
   * - counter read
     - COUNTER_LO returns the index of a beat in the cycle before the read is
       taken
   * - commit with the engine idle
     - COMMIT_BUSY was seen clear after 86 polls of BEAM_STATUS (``adaptive_rules``)
   * - cover points
     - 32 of 32 hit

Soak
~~~~

We ran ``make test-soak TB_PAR=4`` with seeds 1 to 20 on the 44 tests other than
``round_floor`` (880 runs, 47 minutes on a shared machine), before the second
seeds joined ``TB_TESTS``. The streaming tests were then run again with the
corrected model on seeds 1 to 20 and 21 to 40 (``SOAK_FIRST=21``).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - first soak
     - 877 of 880 pass. ``regs_strobe`` seeds 5, 7 and 15 failed on ``irq``,
       which the model expected high from 24 cycles after an idle commit of beam
       0 and which rose 257 cycles after the request, when the commit took
       effect
   * - cause
     - a model fault. The model raised BEAMb_COMMIT at the commit request, while
       the specification sets it when the commit takes effect, 257 to 260 cycles
       after an idle request. Only seeds whose random INT_ENABLE sets that bit
       see it on ``irq``. The model now leaves the bit open until the latest end
       of the copy, and the three logs pass
   * - streaming tests again
     - 520 of 520 pass on seeds 1 to 20, and 520 of 520 on seeds 21 to 40
   * - design faults
     - none found
   * - CI after the second seeds
     - ``make test`` then ran 91 top-level runs, all passing, 32 of 32 cover points.
       On the 8-core machine, while other jobs held a load of 13 to 15, its
       wall time went from 122 s to 220 s and 237 s in two runs, and its CPU
       time (user and system) from 286 s to 481 s. The added 195 CPU seconds
       are 24 s when spread over 8 free cores, but the growth on a free machine
       has not been measured

Adaptive tests
--------------

The adaptive tests run on the same testbench. Their scenarios (array, interferers,
constraints, loading) come from ``dv/model/ayb_model/scenario.py``, which writes
stimulus and configuration files into ``$(BUILD)/tb/adaptive/seed<N>`` before
the runs, one folder for each seed of an adaptive test in ``TB_TESTS``. Seed 1 is
each case as listed. A later seed keeps the beams, powers and loading, draws new
noise and tone phases, and moves every interferer by up to 3 degrees in theta and
6 degrees in phi. The checker rebuilds the scenario of the seed in the log.
Every adaptive test runs on seeds 1 and 2, except the tests of meeting points
(``adapt_meet_*`` and ``adapt_gap_*``), ``adapt_pivot_last``,
``adapt_range_fault``, the four tests of *Exact cycles of the engine* and the two
of *Restart after an abort and the beams reported*, which run on seed 1.
``check_adaptive.py`` rebuilds every window's covariance from the logged lane
data, solves it with the bit-accurate solver model (``solver.py``, written from
*Weight solver* and *Weight solver arithmetic*) and with SciPy's double-precision
Cholesky solve (``lcmv.py``), and checks:

* live weights, scale and TTD read back over APB, bit-exact against the model,
* the shadow read back while the host owns it, bit-exact against the model, and
  BEAM_STATUS.LIVE, HOST_OWNS, AUTO and SHADOW_BUSY in the cycles given in
  *Exact cycles of the engine*,
* the beat of every automatic swap, on time or late, with no tolerance (see
  below),
* every output sample of both beams against the banks that the expected swaps
  make live,
* the output SINR on the steered taps within 0.5 dB of the double-precision LCMV
  solution on the same snapshots and loading,
* each constraint within ``|c_j^H w - f_j| <= 2^(E - 8)``,
* adaptation time (window end to new weights live) at most 14,400 clocks, and
  every SOLVE_CYCLES read equal to the specified value of the beams taking part,
* SOLVE_STATUS, WIN_END and the engine interrupt bits, and the SWAP, LATE and
  DISCARD bits of both beams also when the model expects no event,
* SOLVE_FAULT and BEAMb_FAULT clear in every INT_STATUS read while no solve of
  the run has faulted,
* LANE_MISMATCH, ELEM_SAT and BEAMb_OVERFLOW of INT_STATUS and every bit of the
  ELEM_SAT register at the cycles of the Interrupts table (see *Port status bits
  in adaptive runs*),
* BEAM_STATUS.COMMIT_BUSY against the last commit of the beam (see *Exact
  cycles of the engine*).

The shadow writes of every solve are timed from the write phase of *Solve and
result* in the interface specification, with the schedule shortened as it gives
when a beam leaves. That schedule sets the cycle of each beam's last shadow
write, the end of the solve and the end of its write phase. SOLVE_STATUS,
SOLVE_CYCLES and the solve's INT_STATUS bits must show the new values from the
cycles given there, and no read is left open.

The ``tuser`` bank bits must show every automatic swap exactly where *Automatic
swaps* puts it, which depends on the cycle of the beam's last shadow write in
that schedule.

Misses are printed as a list, and a check that fails on a listed issue is
reported as *Known issues* describes. ``make test-model-adaptive`` checks the
model pieces themselves against exact rational arithmetic, ``numpy.einsum`` and
SciPy. The solver model runs each factorization and substitution step on NumPy
arrays of encodings, and the self-test also checks these array operators against
the scalar ones bit for bit, including the exponent gap past which an addend no
longer changes a sum. The checkers and the self-test run BLAS on one thread,
because they run in parallel and idle OpenBLAS threads spin on a loaded machine.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - case
   * - ``adapt_sinr1`` to ``adapt_sinr3``
     - one to three interferers at 30 dB INR over the full band with true delays,
       a common TTD per beam that differs between beams, swap exactly at window
       end plus 28,800 samples, two windows at interval 270 in ``adapt_sinr3``
   * - ``adapt_kseq``
     - first solve after reset with K = 1 and 3, then K = 4, then K = 1, 2 and 3
       with stale columns left in the constraint store; swap offsets that put the
       target on each beam's last shadow write and one beat before it, at even
       and odd positions
   * - ``adapt_time``
     - K = 4 on both beams, swap offset 0, adaptation time and SOLVE_CYCLES
   * - ``adapt_fallback_qw``
     - shared fault (dead element, zero loading) while pending quiescent writes
       run, live weights equal the committed quiescent set
   * - ``adapt_dead``
     - dead element: zero loading falls back with the pivot index, nonzero loading
       solves and meets the SINR and constraint checks
   * - ``adapt_full``
     - full-scale interferer saturating the front end during the window, then
       four rounds in which element 0's calibration goes from 0 to a gain of
       (2, 2) while every other element's is 0, with INT_STATUS or ELEM_SAT read
       4 or 5 cycles after that beat
   * - ``adapt_swap_last``
     - a manual swap on the window's last snapshot and on the odd index after the
       next one, while the other beam adapts
   * - ``adapt_reset``
     - reset in mid-solve, an access in the first cycle after it, reset values,
       then a first solve after reset
   * - ``adapt_abort``
     - abort in mid-solve and during the bank write, live banks untouched, next
       solve bit-exact
   * - ``adapt_reconfig``
     - one beam committed, re-steered, made adaptive, cleared in mid-solve,
       disabled and swapped by hand while the other beam adapts
   * - ``adapt_ttd_refuse``
     - commits with unequal TTD refused, the committed set kept
   * - ``adapt_commit_window``
     - interval 270 with commits before and after a configuration point, no solve
       mixes two configurations
   * - ``adapt_commit_rules``
     - pending writes and a second commit refused while COMMIT_BUSY
   * - ``adapt_preset``
     - counter preset half its range away during a solve, automatic swap on time
   * - ``adapt_arm_cancel``
     - arm pending and half a shadow written when ADAPTIVE is set, no swap at the
       armed index
   * - ``adapt_partial_update``
     - partial update after a commit keeps the other committed fields
   * - ``adapt_dead_first``
     - as ``adapt_dead`` with element 0 dead, so the zero pivot is index 0
   * - ``adapt_dead_last``
     - as ``adapt_dead`` with element 15 dead and K = 4 and 1, so the zero pivot
       is index 60, in the last group of eight rows
   * - ``adapt_beam1_fault``
     - beam 1's second constraint column written as zeros, so beam 1 alone falls
       back with a Gram pivot fault while beam 0 solves the same window; then
       K = 2 and 1 committed on both beams and solved; then beam 1 alone with
       the zero column again

Register, interrupt and reset tests
-----------------------------------

These tests cover the control interface at the top level: every register and
window, every PSLVERR rule, the interrupt and the resets. They are written from
the sections "APB access", "Registers", "Interrupts" and "Clock and reset" of the
*Ayacucho-ABF interface specification*. The tasks are in ``dv/tb/ayb_tb_regs.svh``
and use the same log, model and checkers as the other top-level tests.

The streaming model predicts every register access that does not depend on the
adaptive engine. Once the engine has run, it leaves the engine registers open, so
the engine outcomes that the specification fixes are checked in the testbench
itself, each against a number from the specification:

* a status bit is set within 24 cycles of its event;
* the engine is idle (ENGINE_STATUS[3:0] zero) 8 cycles after an abort, and
  ABORT_DONE is set 24 cycles later;
* WIN_END is the counter index of the beat carrying the 256th snapshot, counted
  from the first valid beat in the cycle of the SINGLE write;
* SOLVE_DONE comes within 14,400 clocks after the window end, so an automatic swap
  28,800 samples after a gap-free window end is on time, and SOLVE_CYCLES equals
  the specified value for beam 0 taking part alone and for no beam;
* an idle commit ends within 260 cycles, and a commit that waited ends after an
  abort or at the next window start at the latest.

A failed expectation is a testbench error, so it fails the run. Each run prints
the number of expectations that held.

.. list-table::
   :header-rows: 1
   :widths: 16 8 56 20

   * - test
     - seeds
     - stimulus and checks
     - measured
   * - ``regs_map``
     - 1, 2
     - reset value of every register and every word of SHADOW_W, LIVE_W, CFG_QW
       and CFG_C on both beams; ID and VERSION; a read and a write with a random
       PSTRB on every unmapped word below 0x3000 (holes inside the blocks
       included) and on one word in every 64 bytes above; writes with all 16
       PSTRB patterns to every read-only register, LIVE_W included
     - unmapped words
   * - ``regs_strobe``
     - 1, 2
     - all 16 PSTRB patterns, each followed by a read, on every writable global
       register, CAL and ALIGN of all 16 elements, and on both beams every
       register, every SHADOW_W word, three words of CFG_QW and CFG_C and
       CFG_COMMIT; command registers and RAM windows refuse every partial
       pattern; ENGINE_CTRL only with patterns that cannot act
     -
   * - ``regs_strobe_qw``
     - 1, 2
     - all 16 PSTRB patterns, each followed by a read, on every CFG_QW word of
       both beams, the first ones inside the clear after reset; every window
       word read back at the end
     -
   * - ``regs_strobe_c``
     - 1, 2
     - the same on every CFG_C word of both beams
     -
   * - ``regs_refuse``
     - 1, 2
     - unprivileged writes (PPROT 000, 010, 100, 110) on every block, command
       registers with values that would act, refused with one wait state;
       WIN_INTERVAL, SWAP_OFFSET and CFG_K out of range directly and after byte
       merging, bits outside a field ignored; odd counter presets; shadow writes
       and arms of an adaptive beam; commits with unequal TTD; every pending
       register, both RAM windows and a second commit refused while COMMIT_BUSY
     - polls until COMMIT_BUSY clears
   * - ``regs_live``
     - 1, 2
     - wait states of CFG_C and CFG_QW right after reset, idle and during a commit
       copy, of register reads and writes (1) and of weight-bank and
       configuration reads (2); LIVE_W, LIVE_SCALE, LIVE_TTD and the shadow
       read back after two manual swaps on each beam; writes to the live bank
     - wait states per case
   * - ``int_sources``
     - 1, 2
     - each source that needs no engine (lane mismatch, ingest and output
       saturation, swap, late swap, arm cancel, commit) set alone; INT_ENABLE
       gates ``irq`` both ways; clears of the other bits and writes of 0 leave
       it; its own write of 1 clears it; then clears of LANE_MISMATCH, ELEM_SAT
       and BEAM0_OVERFLOW while their events come in every cycle
     -
   * - ``int_engine``
     - 1, 2
     - beam 0 adaptive and disabled, beam 1 manual under the model; SINGLE
       windows for WINDOW_END (with WIN_END and ``irq``), SOLVE_DONE and
       SOLVE_CYCLES, a swap on time and a late one (SWAP_OFFSET 0), a commit and
       pending writes during a window, DISCARD by clearing ADAPTIVE in mid-solve,
       a zero constraint (BEAM0_FAULT, cause 2), zero data (SOLVE_FAULT at pivot 0,
       cause 1), zero data with no beam taking part (SOLVE_FAULT with ``irq``,
       SOLVE_STATUS with NONFINITE and pivot 0, both causes 0, SOLVE_CYCLES
       13,106, no beam interrupt),
       RUN set during a read-out (WINDOW_LATE), the deferred start beat from
       the WIN_END of its window, RUN cleared (ABORT_DONE)
     - solve cycles, commit timing
   * - ``reset_alone``
     - 1, 2
     - a reset with no traffic, then three resets in mid-traffic with arms, sticky
       bits and ``irq`` set and an access in flight (register, CFG_QW write in its
       wait states, CFG_C read); after each, a write whose first access cycle is
       the first cycle out of reset, completing two cycles later, with a valid
       beat in that cycle, and every register read back
     - first access cycle
   * - ``reset_first``
     - 1, 2
     - three quiet resets, three in mid-traffic with arms pending and a CAL
       write in flight, and three 2,500 cycles into a solve with a CFG_C read in
       flight. After each, one access whose first access cycle is the first,
       second or third cycle out of reset: a BEAM_CTRL write, a LIVE_W read or
       a refused VERSION write, each kind once at each cycle over the three
       contexts. Expected completion 2, 1 and 1 wait states after the first
       access cycle for the write and the refused write, and 3, 2 and 2 for the
       read, PSLVERR only on the refused write
     - completion cycle
   * - ``reset_solve``
     - 1, 2
     - a reset 2,500 cycles into the solve of a SINGLE window, asserted inside a
       shadow write; the first-cycle write and beat; every register and window
       word at its reset value, and still so after the solve would have ended;
       then a window and solve that end normally
     - first access cycle
   * - ``reset_solve_both``
     - 1, 2
     - as ``reset_solve`` with both beams adaptive and no beam under the model
       during the window, the reset asserted inside a CFG_C read; after the
       reset both beams stream bank 0 under the model until the old solve and
       its swap would have ended; then a restart in which both beams solve, swap
       on time (SWAP set, LATE clear, LIVE 1) and go live with the committed
       shift and TTD and non-zero weights, SOLVE_STATUS 0
     - solve cycles after the reset
   * - ``reset_solve_beam1``
     - 1, 2
     - the same with beam 1 adaptive alone while beam 0 streams under the model;
       beam 0 must not swap in the restart
     - solve cycles after the reset
   * - ``shadow_hold_two``
     - 1, 2
     - a second swap armed in the cycle in which the first is decided, 1 to 8
       beats after it, and a SHADOW_SCALE write right after the arm, held
       across both swaps or landing in the bank that goes live; the output
       under the model
     - completion cycle and wait states
   * - ``abort_engine``
     - 1, 2
     - ABORT with RUN kept high in mid-window and with RUN low in mid-solve, a
       commit waiting at each; an access two cycles after the abort with beats on
       the lanes; engine idle, ABORT_DONE, the waiting commit taken; no window
       start while RUN stays high, no SOLVE_DONE and no swap after the aborted
       solve, live bank of beam 0 unchanged; a SINGLE window afterwards ends
       normally
     - access cycle after the abort

Model additions
~~~~~~~~~~~~~~~

The streaming model gained four behaviours for these tests, all from the
specification:

* CFG_QW and CFG_C read as zero after reset (the constraint RAMs are cleared).
* A commit requested with the engine idle keeps the beam's pending set locked for
  at least 250 cycles, because its copy takes 257. Pending writes with a non-zero
  PSTRB and a second commit are expected to fail in that time. A write with
  PSTRB 0000 is left open.
* When the events of a sticky bit arrive in every cycle from 24 cycles before a
  clear up to the clear, one of them falls in the clock of the clear, so the bit
  is expected to read 1 afterwards (cover point ``clear_in_event_clock``). For the
  output overflow bits, whose logged event is the output beat, the window also
  reaches 18 cycles past the clear.
* A beam that is adaptive while the engine has been started has its banks, its
  LIVE, AUTO, COMMIT_BUSY and SHADOW_BUSY bits and its SWAP, LATE and DISCARD
  interrupts left open until the next reset, and COMMIT interrupts are open once
  the engine has run. The tests keep such a beam disabled.

Results
~~~~~~~

We ran ``make test-top`` on the RTL with the registered APB response, with the
tests above and the strobe, reset and hold tests added to the list.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - every register, interrupt and reset test passes, the new ones included
   * - wait states
     - 1 on every register access and every refused access (unprivileged
       writes, refused RAM window writes during a commit copy), 2 on weight-bank
       and configuration reads (LIVE_W, CFG_F, COUNTER_LO) and on idle CFG_C and
       CFG_QW reads, 1 on idle CFG_C and CFG_QW writes, 256 for a CFG_C read in
       the clear after reset, 257 for a CFG_C read during its own beam's commit
       copy, 2 for the other beam's RAM during a commit; the model predicted the
       taken cycle of every access
   * - shadow write after a swap
     - taken one cycle after the swap beat it lands in the bank that goes live,
       later ones complete at the swap beat + 10 (``shift_release``); held across
       two swaps, 7 to 13 wait states for a second swap 1 to 7 beats after the
       first (``shadow_hold_two``)
   * - first cycle out of reset
     - while the port still opened in the first cycle out of reset, a write
       whose first access cycle was that cycle completed one cycle later and a
       valid beat was taken in that cycle, after each of the four resets of
       ``reset_alone`` and the reset of each of the three ``reset_solve`` tests
       (see *Clear of ADAPTIVE and the port after reset* for the present
       figures); after an abort the next access completes 3 cycles later
   * - engine
     - SOLVE_CYCLES 13,165 with beam 0 alone, 13,167 with beam 1 alone and
       13,231 with both beams, SOLVE_DONE seen 13,206 cycles after the window
       end; after a reset in mid-solve the restart solves without a fault and
       swaps on time with either and both beams adaptive; WINDOW_LATE seen 430
       cycles after the window end when RUN was set in the read-out
   * - cover points
     - 32 of 32 over the streaming and register runs

Requests that meet
------------------

These tests place two requests on one address or resource in the same cycle, or
one cycle apart, at the points that the table "Requests that meet" and the
sections it refers to in the *Ayacucho-ABF interface specification* fix. The
tasks are in ``dv/tb/ayb_tb_meet.svh``. Each access is set up in the cycle before
the one in which the block must take it, and the testbench computes that cycle
from the start beat of the window and the specified SOLVE_CYCLES, because the
streams of these tests have no gaps unless a test makes one. The tests drive
stimulus only. The streaming tests are checked by the streaming model and the
``adapt_*`` tests by the adaptive checker.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - test
     - seeds
     - stimulus
   * - ``meet_arm``
     - 1, 2
     - arms taken in cycle t with the index of lane 0 or lane 1 of the beats in
       t - 1, t and t + 1, on a random beam; again with no beat in cycle t, so
       that the next beat is the first one the arm sees
   * - ``meet_preset``
     - 1, 2
     - counter presets taken in the cycle whose beat carries, or would carry, an
       armed index: onto the index at lane 0 and at lane 1, past it, back from
       it, in a cycle without a beat, and one cycle after the beat that carried it
   * - ``meet_reset_hold``
     - 1
     - five accesses whose PSEL and PENABLE stay high while reset is asserted and
       released (a BEAM_CTRL write, an arm, a COUNTER_LO read, a shadow write with
       reset asserted in the setup phase, a CFG_C read held by the clear), with
       beats on the lanes throughout
   * - ``adapt_meet_end``
     - 1
     - RUN at interval 270 with beam 0 adaptive. SWAP_OFFSET written one cycle
       after the window-end beat, with the value that puts the swap sample's beat
       in the cycle of the last shadow write. Beam 1 made adaptive five cycles
       after the end beat, LOADING written 150 cycles after it. SWAP_OFFSET
       written five cycles after the next end beat, beam 1 made manual one cycle
       after the third
   * - ``adapt_meet_last``
     - 1
     - beam 0 solving alone with a swap offset of 0. ADAPTIVE cleared in the
       cycle of the last shadow write and one cycle after it, ABORT one cycle
       after it and nine cycles before it, one SINGLE window each. The shadow is
       read back after each clear
   * - ``adapt_clear_alone``
     - 1, 2
     - ADAPTIVE cleared one cycle before, in and one cycle after the cycle of
       the beam's own last shadow write, one SINGLE window each. Beam 0 solving
       alone with a swap offset of 0, so its late swap is due on the beat of that
       cycle, and beam 1 solving alone with its swap sample's beat four cycles
       after its last write. After each solve the shadow, the live bank,
       BEAM_STATUS and INT_STATUS are read back
   * - ``adapt_clear_both``
     - 1, 2
     - the same with both beams taking part. Beam 0 is cleared around its own
       last write (13,165 clocks) with a swap offset of 0, and beam 1 around the
       last write of the solve (13,231 clocks) with both swap samples' beats
       four cycles after it. The other beam's swap is collected each time
   * - ``adapt_clear_swap``
     - 1, 2
     - ADAPTIVE cleared one cycle before, in and one cycle after the cycle of
       the beat that carries the beam's automatic swap sample, one SINGLE
       window each. The swap sample's beat comes six cycles after the last
       shadow write, so only the swap is pending. Beam 0 solving alone with an
       even swap sample and beam 1 alone with an odd one, then both beams with
       both swaps due on one beat, beam 0 cleared with an odd sample and beam 1
       with an even one. After each clear INT_STATUS, BEAM_STATUS, the live
       bank and the shadow are read back, and the other beam's swap is
       collected
   * - ``adapt_meet_write``
     - 1
     - both beams adaptive, beam 1 made manual 16 cycles before the last shadow
       write of the solve. The host rewrites beam 1's whole shadow at once, scale
       and TTD first and the weights from the last one down, while the engine
       would still be writing it, and swaps it by hand. A counter preset is
       then taken in the cycle of the beat that carries beam 0's automatic swap
   * - ``adapt_meet_commit``
     - 1
     - a commit taken with the engine idle, three cycles before a SINGLE window
       start, then a commit taken three cycles after the next start, and a third
       window that uses the second commit
   * - ``adapt_meet_engine``
     - 1
     - SINGLE in the same write as ABORT with the engine idle, SINGLE one access
       later, and SINGLE written again during that window and during its solve
   * - ``adapt_meet_take``
     - 1
     - with the engine stopped, beam 1 made adaptive one cycle before, in and one
       cycle after the beat of its armed swap. Then RUN at interval 270 with beam
       0 adaptive, five windows, and requests after each end beat in cycle c,
       every one with a new value. Beam 1 made adaptive at c + 1 and at c + 2,
       made manual at c + 2 and at c + 7, SWAP_OFFSET written at c + 2 and at
       c + 3, LOADING written at c + 142, c + 143 and c + 141
   * - ``adapt_meet_done``
     - 1
     - beam 0 solving alone with a swap offset of 0, five SINGLE windows. SINGLE
       taken one cycle before the last shadow write and again four cycles later,
       SINGLE in the cycle of the last write, SINGLE one cycle after it, ABORT one
       cycle before it and ABORT in it
   * - ``adapt_meet_point``
     - 1
     - RUN at interval 470, so that each window starts 595 cycles after the
       solve of the window before has ended. Commits with a new K taken one
       cycle after a solve ends, at a start beat and one cycle after the next
       start beat, and a pending write while the first and the third wait
   * - ``adapt_meet_solve_end``
     - 1
     - RUN at interval 270, so that each solve end is the configuration point of
       the next solve. Commits with a new K taken one cycle before a solve ends,
       in the cycle in which the next one ends and one cycle after the third
       ends, and a pending write while the last one waits

Model additions
~~~~~~~~~~~~~~~

The models follow these rules of the specification, which no test had reached
before:

* An access held through a reset has its first access cycle in the first cycle
  out of reset (both models).
* SWAP_OFFSET and the participation of the beams count as written up to the
  cycle after the window-end beat. The adaptive checker first took SWAP_OFFSET
  in the cycle of the end beat, which ``adapt_meet_end`` showed to be wrong, and
  then took both two cycles after the end beat, so a write in that cycle still
  counted. It now takes them after the accesses of the cycle after the end beat,
  and a beam whose ADAPTIVE is cleared two cycles after the end beat takes part
  and leaves with BEAMb_DISCARD.
* LOADING counts as written up to 142 cycles after the window-end beat, where the
  read-out starts. The adaptive checker took it at the end beat, and now takes
  it after the accesses of that cycle. It computes the result of a solve there
  for every beam that took part, and a beam that has left by then gets no bank
  and no swap.
* A solve whose window ended before a reset and whose read-out had not started
  is reported as cut by the reset, not as a missing result.
* A late automatic swap is due at the beat in the cycle of the last shadow write,
  and a swap sample whose beat is in that cycle is on time. The adaptive checker
  accepted both one beat later, as the weight bank did before its fix.
* The adaptive checker now also expects the SWAP and LATE interrupts of every swap
  that it places, manual or automatic.
* A clear of ADAPTIVE makes the engine write in its own cycle and none after it.
  A clear in the cycle of the beam's last shadow write leaves the whole result
  in the shadow, with no swap and with BEAMb_DISCARD. One cycle earlier, the
  shadow holds every new weight and the old scale and TTD, because the bank
  receives the weights first and the scale with the TTD last (*Weight solver*,
  section Schedule). Earlier still, each weight may be old or new. A clear
  after the last write leaves the result and the beam in the solve, drops a
  pending swap with BEAMb_DISCARD, and sets nothing once the swap has been
  made. If no beam stays, SOLVE_CYCLES counts to the last write that was made.
  The checker first stopped the write in the cycle of the clear, as the
  specification then said.
* The configuration point of a window start is the cycle of its start beat. The
  adaptive checker placed it one cycle later.

The three checks that failed here (``clear-at-last-write``,
``abort-after-last-write`` and ``commit-after-start``) were first listed in
*Known issues*, with the adaptive checker printing them as KNOWN. The solver and
its configuration store have since been fixed, and the checker now holds all
three cases strictly.

Results
~~~~~~~

We ran ``make test-top TB_PAR=4 TB_JOBS=4`` with the new entries, 63 runs. The
ten new runs take about 31 s of simulation and 24 s of model checks in CPU time
on a shared machine, of which ``adapt_meet_last`` is the longest at 9 s and 4 s.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - 63 of 63 pass, 32 of 32 cover points hit
   * - streaming and reset tests
     - ``meet_arm``, ``meet_preset`` and ``meet_reset_hold`` pass. Every arm
       and preset swapped at the lane and beat that the model predicted, on time
       or late. With the port open from the first cycle out of reset, a write
       held through reset completed one cycle after that cycle, a COUNTER_LO
       read two cycles after it and a CFG_C read 258 cycles after it
   * - adaptive tests
     - the five ``adapt_meet_*`` tests pass, two of them with KNOWN checks. A SWAP_OFFSET
       written one cycle after the end beat applies to that window. Beam 1 made
       adaptive five cycles after the end beat takes no part, and made manual one
       cycle after it takes no part. The engine writes no word of a shadow that
       the host took back 16 cycles before the last write, and a counter preset
       at the beat of an automatic swap leaves the swap in place. SINGLE with ABORT
       starts no window, and a SINGLE during a window or its solve changes
       nothing
   * - late swaps
     - every late automatic swap of every adaptive run is on the beat in the
       cycle of the last shadow write, and a swap sample whose beat is in that
       cycle swaps on time with LATE clear. Before the weight bank's fix the
       same runs showed every late swap one beat later
   * - KNOWN checks
     - a clear of ADAPTIVE in the cycle of the last write leaves SOLVE_CYCLES at
       13,165 (``clear-at-last-write``), an abort one cycle after the last write
       leaves SOLVE_DONE clear (``abort-after-last-write``), and the commit three
       cycles after a window start is used by that window's solve
       (``commit-after-start``)

After the fixes we ran the same entries again with ``dv/tb/run_tests.py`` and
four jobs (the five ``adapt_meet_*`` runs, every other ``adapt_*`` entry,
``int_engine``, ``abort_engine``, ``reset_solve*`` and ``regs_*``, 37 runs). All
37 pass with no KNOWN check. In ``adapt_meet_last`` SOLVE_CYCLES reads 13,164
after the clear in the cycle of the last write, and the abort one cycle after
the last write leaves SOLVE_DONE set and SOLVE_CYCLES at 13,165. In
``adapt_meet_commit`` the solve of the window that the commit follows by three
cycles uses the earlier set. The streaming ``meet_*`` entries were not rerun.

For ``adapt_meet_take``, ``adapt_meet_done``, ``adapt_meet_point`` and
``adapt_meet_solve_end`` and the checker that follows the specification for
ADAPTIVE, SWAP_OFFSET and LOADING, we ran ``dv/tb/run_tests.py`` with four jobs on
every ``adapt_*`` entry and ``int_engine`` (30 runs), and
``make test-model-adaptive``. All 30 runs pass with no KNOWN check, and
``make test-model-adaptive`` passes with 20,169 checks. No check of the design
failed. Each of the four new runs takes 6 to 10 s of simulation in CPU time.
The streaming entries were not rerun, because only the adaptive checker and the
adaptive tests changed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - result
   * - ``adapt_meet_take``
     - ADAPTIVE set one cycle before or in the cycle of the armed swap beat
       cancels the arm (BEAM1_ARM_CANCEL, no swap), and one cycle after it the
       swap has been made and nothing is cancelled. Beam 1 made adaptive at c + 1
       takes part (SOLVE_CYCLES 13,231), and at c + 2 it does not. Made manual at
       c + 2 or c + 7, it takes part and leaves with BEAM1_DISCARD, and
       SOLVE_CYCLES reads 13,165. SWAP_OFFSET written at c + 2 or c + 3 moves the
       swap of the next window only. LOADING written at c + 141 or c + 142 is
       used by the solve of that window, and at c + 143 it is not
   * - ``adapt_meet_done``
     - SINGLE one cycle before the last shadow write is ignored. SINGLE in that
       cycle or one cycle after it starts a window at the beat of its own cycle.
       ABORT one cycle before the last write discards the solve (no SOLVE_DONE, no
       swap, SOLVE_CYCLES unchanged), and ABORT in it keeps the solve
       (SOLVE_DONE, SOLVE_CYCLES 13,165) and discards its swap
   * - ``adapt_meet_point``
     - a commit taken one cycle after a solve ends is used by the next solve,
       and a pending write 20 cycles before that window's start beat is refused.
       A commit at a start beat is used by that window's solve, and one a cycle
       after the next start beat is not
   * - ``adapt_meet_solve_end``
     - commits taken one cycle before a solve ends and in the cycle in which it
       ends are used by the next solve, and one taken a cycle after it is not. A
       pending write 1,000 cycles after that commit is refused

Clear of ADAPTIVE and the port after reset
------------------------------------------

Two outcomes of the specification changed. The engine write in the cycle of a
clear of ADAPTIVE is now made, and no automatic swap of that beam follows. The
APB port opens one cycle after the block leaves reset, while lane beats are
still taken from the first cycle. The models and the checkers follow both (see
*APB timing*, the checker table and the model additions of *Requests that
meet*). The register checkers bound to ``ayb_regs`` and their formal mirrors
expect no host port selected in the first cycle out of reset, no PREADY and no
new setting in the first two, and a local access that starts in the first
cycle to complete in the third. ``adapt_meet_last`` now also reads the shadow
back, and ``adapt_clear_alone``, ``adapt_clear_both`` and ``reset_first`` were
added.

On the RTL before the change, ``adapt_clear_alone`` failed with 10
misses: after a clear one cycle before the last write, weight 63 of the shadow
read 0 instead of the new value, after a clear in the cycle of the last write
SHADOW_SCALE and SHADOW_TTD read their old values, and SOLVE_CYCLES read one
clock short. ``reset_first`` stopped on ``a_no_ready_after_release``, because
an access that started in the first cycle out of reset completed in the second.

We then ran ``make test-top TB_JOBS=2 TB_PAR=2`` on the RTL with the registered
clear and the later port opening, 109 runs. It took 19
minutes on the shared machine.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - 109 of 109 pass with no KNOWN check, 32 of 32 cover points
   * - clear of beam 0 alone, swap offset 0
     - one cycle before its last write: DISCARD, no swap, the new weights with
       the old scale and TTD in the shadow, SOLVE_CYCLES 13,164. In the cycle
       of the last write: DISCARD, no swap although the late swap was due on
       that beat, the whole result in the shadow, SOLVE_CYCLES 13,165. One cycle
       after it: the swap on that beat (SWAP and LATE), no DISCARD, the old live
       set in the shadow
   * - clear of beam 1 alone, swap due four cycles after the last write
     - one cycle before, in and one cycle after the last write: DISCARD and no
       swap each time, SOLVE_CYCLES 13,166, 13,167 and 13,167. The shadow holds
       the new weights with the old scale and TTD after the first clear and the
       whole result after the other two
   * - both beams, clear of beam 0 around 13,165 clocks
     - as for beam 0 alone, and beam 1 swaps late at 13,231 clocks with
       SOLVE_CYCLES 13,231 in all three rounds
   * - both beams, clear of beam 1 around 13,231 clocks
     - DISCARD and no swap of beam 1 in all three rounds, shadow as for beam 1
       alone, beam 0 swaps on time at 13,235 clocks, SOLVE_CYCLES 13,230,
       13,231 and 13,231
   * - first three cycles out of reset
     - a register write or a refused write that starts in the first cycle
       completes in the third, and a LIVE_W read in the fourth; one that starts
       in the second or third cycle has its usual one or two wait states. The
       same after quiet resets, resets in mid-traffic and resets in mid-solve
       (``reset_first``), with a beat taken in the first cycle after each reset
       with traffic. The write of ``reset_alone`` and of the three
       ``reset_solve`` tests completes in the third cycle out of reset
   * - access held through reset
     - a write completes two cycles after the first cycle out of reset, a
       COUNTER_LO read three and a CFG_C read 258, still bounded by the clear of
       the constraint RAMs (``meet_reset_hold``)

The clear tests were added on seed 2 as well after that run, because a seed
changes their scenario data, and both seed 2 runs pass.
After a later clean-up of the adaptive checker that changed none of its rules,
the 47 adaptive logs of that run were checked again and all pass. After the
register mirror gained its check of the second cycle out of reset, 16 runs were
repeated with ``dv/tb/run_tests.py`` (``reset_first`` and ``reset_alone`` and
``reset_traffic`` on both seeds, ``reset_solve``, ``reset_solve_both``,
``reset_solve_beam1``, ``meet_reset_hold``, ``regs_basic``, ``regs_strobe``,
``adapt_reset``, ``adapt_clear_alone``, ``adapt_clear_both`` and
``adapt_meet_last`` on seed 1), and all pass.

Clear of ADAPTIVE at an automatic swap beat
-------------------------------------------

A clear of ADAPTIVE now discards an automatic swap whose swap sample's beat is
on the lane ports in the cycle of the clear or later, and a swap whose beat came
earlier has been made. ``adapt_clear_swap`` drives that meeting (see the test
table of *Requests that meet*). The testbench places the clear from the
window-end beat, the swap offset and the rule of *Automatic swaps*, because its
streams have no gaps. The adaptive checker needed no new rule. It applies the
access of a cycle before the beat of that cycle, so a clear in the cycle of the
swap beat drops the pending swap, and it expects BEAMb_DISCARD only when a swap
or a result was dropped.

To see that the run tells the outcomes apart, we checked the seed 1 log again
with two altered copies of the checker, which are not kept. A copy
that lets a clear leave the pending swap in place reported 1,412 misses, and
one that lets the swap beat win over a clear in its own cycle reported 1,204.
The first of these is at the clear in the cycle of the beat, where that copy
expects a swap that the design does not make, and most of the rest follow from
the live bank that it then gets wrong.

We ran ``make test-top TB_JOBS=2 TB_PAR=2`` with ``adapt_clear_swap`` on seeds
1 and 2, and then with ``adapt_clear_alone``, ``adapt_clear_both`` and
``adapt_meet_last`` on seed 1, on the RTL of that revision. The other entries
were not rerun, because only the test list, the new test and the checker's
list of scenarios changed.

No test then drove a clear in a cycle without a beat, with the swap sample's
beat after the gap, or a clear meeting a late automatic swap other than at the
last shadow write. *Clear of ADAPTIVE behind a gap* adds them.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - ``adapt_clear_swap`` passes on both seeds with 5,390 checks each and
       no KNOWN check. Each run is 366,611 cycles and took about a minute of
       simulation on the shared machine. ``adapt_clear_alone``,
       ``adapt_clear_both`` and ``adapt_meet_last`` pass with 2,399, 3,399 and
       1,460 checks
   * - clear one cycle before or in the swap beat
     - BEAMb_DISCARD set, no BEAMb_SWAP of that beam, LIVE unchanged in
       BEAM_STATUS, the old live bank in LIVE_W, LIVE_SCALE and LIVE_TTD, the
       whole result in the shadow, and every ``tuser`` bank bit of the beam
       unchanged past the swap sample. Beam 0 and beam 1, alone and with both
       beams taking part, even and odd swap samples
   * - clear one cycle after the swap beat
     - the swap made on its sample (lane 1 for an odd one), BEAMb_SWAP set with
       LATE and DISCARD clear, LIVE flipped and the old live set in the shadow
   * - the other beam
     - with both beams taking part, the beam that stays swaps on the same beat
       in all six rounds, at 13,237 clocks after the window end
   * - solve
     - SOLVE_CYCLES reads 13,165, 13,167 and 13,231 in every round, so a
       clear after the last shadow write does not change it. Every output
       sample of both beams matches the model (549,706 of beam 0 and 368,619
       of beam 1 on seed 1)

End of a solve of both beams
----------------------------

With both beams taking part, beam 0 makes its own last shadow write at 13,165
clocks after the window-end beat and the solve ends 66 clocks later, at beam 1's
last write (13,231 clocks). The earlier tests drove SINGLE, ABORT and commits
around the end of a solve only with beam 0 solving alone, where the two points
are one. The tests below drive them with both beams, at the end of the solve,
one cycle on either side of it and at beam 0's own last write. The tasks are in
``dv/tb/ayb_tb_meet_end.svh`` and use the timing of *Requests that meet*. Two
requests that meet one solve end are at least four cycles apart, because the
host model needs a cycle between its transfers.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - stimulus
   * - ``adapt_meet_done_both``
     - 1
     - both beams with a swap offset of 0, four SINGLE windows. SINGLE at beam
       0's last write and one cycle before the solve ends, then in the cycle in
       which it ends and one cycle after it. Commits of beam 0 nine and three
       cycles before a solve ends, followed by SINGLE three cycles and one cycle
       after the end. A commit of beam 1 four cycles after a start beat, and one
       of beam 0 in the cycle in which a solve ends, with no window after it.
       BEAM_STATUS is read 256 and 261 cycles after the cycle in which each
       commit must start its copy and then polled until COMMIT_BUSY clears
   * - ``adapt_meet_abort_both``
     - 1
     - both beams with a swap offset of 0, five SINGLE windows, each with both
       shadows first filled with random values by the host. ABORT 33 cycles
       before the solve ends (in beam 1's weights), at beam 0's last write, one
       cycle before the end, in it and one cycle after it. After ABORT_DONE,
       INT_STATUS, SOLVE_STATUS, SOLVE_CYCLES and both banks of both beams are
       read, then both beams are made manual and both banks are read again
   * - ``adapt_meet_point_both``
     - 1
     - RUN at interval 270, so that the end of each solve is the configuration
       point of the next. Commits with a new K taken at beam 0's last write
       (beam 0) and in the cycle in which the solve ends (beam 1), one cycle
       before the next end (beam 0) and one cycle after the third end (beam 1),
       with a BEAM_STATUS read 1,000 cycles after that commit
   * - ``adapt_pivot_last``
     - 1
     - both beams, zero loading, one SINGLE window whose start beat is placed so
       that the lane sample of element 15 three positions before every snapshot
       is zero

Pivot fault at index 63
~~~~~~~~~~~~~~~~~~~~~~~

Index 63 is element 15 at tap 3, so z[63] = x_15[p - 3] for the snapshot at
position p. The factorization faults first at pivot 63 when z[63] lies in the
span of the other 63 entries over the window while those keep their full rank.
The plant model does not give that. Its noise keeps every entry at full rank,
and its only exact rank loss is a dead element, which zeroes z[4e] to z[4e + 3]
together and so faults at index 4e, which is 60 for element 15.

We reach it with directed lane data. The scenario stimulus of ``adapt_i1``
repeats every 32,768 beats, a multiple of the snapshot period, so zeroing lane 1
of element 15 in every 64th stimulus beat zeroes one aligned sample in 128 of
that element. The SINGLE write is then taken in the cycle whose beat puts every
snapshot three positions after such a zero. Row 63 of R is then exactly zero,
every update of D[63] keeps it at zero, and with zero loading the pivot test
fails at 63 and at no earlier index. The model reached this before the test was
written, and the checker fails the run if the model's result of the window is
not a shared fault at pivot 63 with NONFINITE. A calibration of element 15 that
is zero for exactly the beat that carries p - 3 would do the same with host
settings, with a few gap cycles after that beat in each snapshot period so that
the write that restores it is taken before the next beat. We did not build it.

A non-finite result in one beam's own solve is still driven only in the solver
unit testbench.

Model additions
~~~~~~~~~~~~~~~

* After an abort in cycle t, the adaptive checker keeps the shadow of each beam
  whose result was still being written, word by word, instead of forgetting it.
  An abort stops the solve within 8 cycles (*Abort*), so a weight written before
  t holds the new value, one written after t + 8 the old one, and one written
  in between may hold either. The scale and TTD follow the same rule and are
  not compared while either value is allowed. The cycle of each write comes
  from the schedule that the checker already uses for a clear of ADAPTIVE.
  A beam that swapped before the abort keeps its old live set in the shadow.
* COMMIT_BUSY of every BEAM_STATUS read is checked against the last commit of
  the beam. It reads set from the cycle after the request until the commit is
  taken. A commit taken with the engine idle at its request reads set up to
  256 cycles after the request and clear from 261 cycles after it. One that
  waited and was taken when the engine became idle reads clear from 261 cycles
  after that cycle. A commit taken at a configuration point or by an abort is
  not bounded after it is taken, and neither is one requested in the clear
  after reset.

Results
~~~~~~~

We ran ``dv/tb/run_tests.py`` with three jobs on every ``adapt_*`` entry of
``TB_TESTS``, the four new ones included (61 runs), because the checker changed.
All 61 pass, and on the RTL of that time one check of ``adapt_meet_done_both``
was KNOWN (``commit-at-idle``), which the change in *Commit at a one-cycle idle*
removed. The streaming entries were not rerun, apart from
``meet_arm`` and ``meet_reset_hold`` on seed 1, which pass. ``adapt_abort``
reads its shadows while the beams are adaptive, so the new abort rule of the
checker compares nothing there.

The four new runs took 66 s of simulation (22, 24, 14 and 6 s) and 49 s of
checks (18, 11, 18 and 3 s) in CPU time, on the shared machine at a load of 16
to 21. After the last edits of the test file (comments and formatting) the four
were run again and pass with the same counts, in 116 s of user CPU time for
simulations and checks together.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - SINGLE
     - ignored at beam 0's last write (13,165 clocks) and one cycle before the
       solve ends (13,230), and a window starts at the beat of the write in the
       cycle in which it ends (13,231) and one cycle later
   * - ABORT during the bank writes
     - 33 cycles before the end, at beam 0's last write and one cycle before the
       end, the solve is discarded (no SOLVE_DONE, SOLVE_STATUS and SOLVE_CYCLES
       unchanged) and neither live bank changes through the abort. Beam 0's late
       swap at 13,165 clocks is made when the abort comes after it and
       discarded when the abort is in that cycle. The shadows hold the new words
       written before the abort cycle and the host's values after it, with the
       old scale and TTD when their write had not come
   * - ABORT at the end
     - in the cycle in which the solve ends, the solve is kept (SOLVE_DONE,
       SOLVE_CYCLES 13,231) and beam 1's swap due on that beat is discarded,
       with the whole result in its shadow. One cycle later both swaps have been
       made. No abort sets a DISCARD bit
   * - words written in the abort cycle
     - in all three aborts during the writes, the word scheduled in the abort
       cycle (weight 31 of beam 1, the scale and TTD of beam 0, weight 63 of
       beam 1) holds the new value, and the word scheduled one cycle later the
       old one. An altered copy of the checker that took those words as old
       (not kept) reported exactly these five reads
   * - commit at the configuration point
     - at interval 270, commits at beam 0's last write, one cycle before the end
       and in the cycle in which it ends are used by the next solve, and one a
       cycle after the end reads COMMIT_BUSY 1,000 cycles later and is not used
       by the next solve
   * - commit with SINGLE
     - a commit in the cycle in which a solve ends reads COMMIT_BUSY set 256
       cycles later and clear 261 cycles later. A commit nine cycles before the
       end, with SINGLE three cycles after it, reads clear 261 cycles after the
       end and is used by that window. A commit three cycles before the end,
       with SINGLE one cycle after it, is used by that window, but COMMIT_BUSY
       still read set 261 cycles after the end and clear 264 cycles after it
       on the RTL before the change in *Commit at a one-cycle idle* (KNOWN
       ``commit-at-idle`` then)
   * - pivot 63
     - SOLVE_STATUS 0x00113F09 (shared fault, NONFINITE, pivot 63, cause 1 on
       both beams), SOLVE_FAULT set, both beams fall back to their quiescent
       sets and swap late at 13,165 and 13,231 clocks, SOLVE_CYCLES 13,231

Commit at a one-cycle idle
~~~~~~~~~~~~~~~~~~~~~~~~~~

In the third window of ``adapt_meet_done_both``, COMMIT_BUSY still read set 261
cycles after the solve ended. The solver reported the engine idle only once its
control was back in its idle state, four cycles after the last write of a solve
of both beams and six cycles after it with beam 0 alone. A commit that had
waited for the solve was missed when a SINGLE written one cycle after the end
started the next window, and it was taken at that window's configuration point
instead. Its copy then started three cycles too late for the bound of *Beam
configuration*. The solver now reports the engine idle from the second cycle
after the last write, once the end of the solve is registered (*Weight solver*,
section Configuration point and prefetch). The change is confined to
``ayb_solver_ctrl``, and the adaptive checker holds the COMMIT_BUSY rule
strictly again.

A commit that waits for a solve of beam 0 alone is read at its bound by
``adapt_commit_bound`` (*Exact cycles of the engine*), which was added after this
change.

We rebuilt the testbench (``make tb-build``) and ran ``dv/tb/run_tests.py`` with
three jobs on every ``adapt_meet_*``, ``adapt_commit_*`` and ``adapt_clear_*``
entry of ``TB_TESTS`` and on ``reset_solve`` (23 runs), then on every other
``adapt_*`` entry and on ``adaptive_rules``, ``int_engine``, ``abort_engine``,
``reset_solve_both``, ``reset_solve_beam1``, ``meet_arm``, ``meet_preset`` and
``meet_reset_hold`` (55 runs). All 78 pass with no ``KNOWN`` check. The other
streaming entries were not rerun.
The solver unit testbench (the ``test-solver`` recipe, compiled with two jobs
and without the coverage merge) passes its main set (193 checks) and its corner
set (280 checks). ``make formal`` proves all five groups, although its
configuration store proof takes ``eng_idle`` as a free input, so the change
cannot reach it. ``make lint``, ``make elab`` and ``make test-model-adaptive``
(20,169 checks) pass.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - commit with SINGLE
     - the commits nine and three cycles before the end, with SINGLE three
       cycles and one cycle after it, read COMMIT_BUSY clear 261 cycles after
       the end and are used by the next window. The commit in the cycle in
       which a solve ends reads set 256 cycles later and clear 261 cycles later
       (``adapt_meet_done_both``, 3,024 checks)
   * - control alone, before placement
     - 1,372 cells, 221 flops, +712 ps at the slow corner, and no new path from
       an input port to an output port (``make synth SYNTH_TOP=ayb_solver_ctrl``).
       The RTL before the change gave 1,434 cells, 221 flops and +703 ps. The
       control has not been laid out again

Clear of ADAPTIVE behind a gap
------------------------------

The earlier adaptive tests ran their streams without gaps, so no clear of
ADAPTIVE met an automatic swap that was waiting for a valid beat. Two tests in
``dv/tb/ayb_tb_gap.svh`` put a gap on the lanes across the beat that would carry
the swap, and clear ADAPTIVE in a gap cycle and around the first valid beat
behind it. Both run the scenario ``adapt_i1`` with RUN at interval 270, one
round per window. The only gaps are the ones that the test places after a
window-end beat, so the testbench adds them to the cycle of the next end beat.

In each round BEAM_STATUS is read four cycles before the clear and three, six
and nine cycles after it, and then INT_STATUS. Before the next window ends,
INT_STATUS, SOLVE_STATUS, SOLVE_CYCLES, the live bank and the shadow of the beam
are read back and the swap of the other beam is collected. A first round without
a clear reads INT_STATUS just before the swap beat and BEAM_STATUS in every
third cycle from about the swap beat on.

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - test
     - seeds
     - stimulus
   * - ``adapt_gap_clear``
     - 1
     - a swap sample whose beat would come six cycles after the beam's last
       shadow write, and a gap of three cycles from that beat on, so the sample
       comes with the first valid beat behind the gap and the swap is on time.
       ADAPTIVE cleared in the first gap cycle, in the last one, in the cycle
       of the swap beat and one cycle after it. Beam 0 alone with an even swap
       sample, and both beams taking part with beam 1 cleared and both swaps
       due on lane 1 of that beat. BEAM_STATUS read without a clear one cycle
       before the swap beat and 2, 5, 8 and 11 cycles after it
   * - ``adapt_gap_late``
     - 1
     - a swap offset of 0, so the swap is late, and a gap of four cycles from
       one cycle before the beam's last shadow write. ADAPTIVE cleared in the
       cycle of that write, in the gap cycle after it, and one cycle before, in
       and one cycle after the first valid beat behind the gap. Beam 0 alone,
       then both beams with beam 1 cleared around the last write of the solve
       while beam 0 swaps late at its own last write. BEAM_STATUS read without
       a clear at the swap beat and 3, 6, 9 and 12 cycles after it

The outcomes follow *Ownership of the shadow* and *Automatic swaps*, and the
adaptive checker needed no new rule for them. A clear in a gap cycle or in the
cycle of the swap beat discards the waiting swap with BEAMb_DISCARD and leaves
the live bank, and a clear one cycle after that beat comes after the swap. A
clear in the cycle of the last write leaves the whole result in the shadow with
no swap.

Status at exact cycles
~~~~~~~~~~~~~~~~~~~~~~

The adaptive checker used to leave reads open around swaps and mode changes.
It now holds them to the cycles that the specification gives, for a swap beat
in cycle s:

* The SWAP, LATE, DISCARD and ARM_CANCEL bits of INT_STATUS come from a port
  event in a known cycle (the swap beat or the write). A read taken in that
  cycle or earlier must not show the event, and a clear taken then does not
  remove it. A read in the 24 cycles after the event, or after a clear in those
  cycles, stays open, because the specification bounds the delay only. Each
  event is judged alone, so a bit that one event has set for certain is checked
  while another event of that bit is still in its window.
* BEAM_STATUS.SHADOW_BUSY reads high in cycles s + 2 to s + 8 of every swap of
  the beam and low in every other cycle.
* BEAM_STATUS.LIVE, LIVE_W, LIVE_SCALE, LIVE_TTD and the shadow registers show
  the banks as they were up to cycle s and exchanged from s + 2. A read taken
  in s + 1 is left open, because the specification gives that cycle for shadow
  writes only. A shadow write taken in s + 1 lands in the bank that goes live,
  where the checker had put it in the new shadow.
* BEAM_STATUS.AUTO reads 0 on a manual beam from the cycle after ADAPTIVE is
  cleared. On an adaptive beam it reads 1 from the cycle after its last shadow
  write of a solve up to the swap beat, and 0 from s + 2, from the cycle after a
  clear, after the checker's abort window of 16 cycles, and before the cycle
  after a window-end beat in which the beam takes part. From that cycle to the
  last shadow write it is left open, because the specification does not say
  whether a swap whose result is still being written counts as pending.

To see that these checks can fail, we checked the two logs again with six
altered copies of the checker, which are not kept. SHADOW_BUSY high up
to s + 9 gave one miss, SHADOW_BUSY from s + 3 one, LIVE from s + 3 one, AUTO
expected 0 after the last shadow write ten, AUTO still pending 100 cycles after
the swap eight, and the swap and late events placed 30 cycles early three, all
of them at the reads of the rounds without a clear or before a clear.

Results
~~~~~~~

We built the testbench with ``make tb-build`` and ran the two tests with
``dv/tb/run_tests.py``. Because the checker changed for every adaptive test, we
also ran the other 57 ``adapt_*`` entries of ``TB_TESTS`` with it, on the
RTL of that revision. No run failed and no check printed KNOWN. The streaming
entries were not rerun, because their model did not change.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - ``adapt_gap_clear`` passes with 4,320 checks in 170,854 cycles and
       ``adapt_gap_late`` with 5,209 in 205,424. Together they took 61 s and
       68 s of simulation in two runs and 35 s of model checks in CPU time, on
       the shared machine at a load of about 18 on 8 cores
   * - clear in a gap cycle, or in the cycle of the swap beat behind the gap
     - BEAMb_DISCARD set, no swap of that beam, LIVE unchanged, SHADOW_BUSY
       low, AUTO low and HOST_OWNS high three cycles after the clear, the old
       live bank in LIVE_W, LIVE_SCALE and LIVE_TTD, the whole result in the
       shadow, and every ``tuser`` bank bit of the beam unchanged. For the late
       swap also when the clear is in the cycle of the last shadow write, which
       lies in the gap
   * - clear one cycle after the swap beat behind the gap
     - the swap made on its sample (lane 1 for an odd one, lane 0 of that beat
       for a late swap), SWAP set, LATE set only for the late swap, DISCARD
       clear, SHADOW_BUSY high three and six cycles after the clear and low
       nine cycles after it
   * - rounds without a clear
     - AUTO high just before the swap beat behind the gap and SWAP and LATE
       clear four or five cycles before it. LIVE unchanged at s - 1 and s and
       exchanged from s + 2. SHADOW_BUSY low at s - 1 and s, high at s + 2,
       3, 5, 6 and 8, and low at s + 9, 11 and 12
   * - the other beam and the solve
     - with both beams taking part, beam 0 swaps on time behind the gap at
       13,240 clocks after the window end in all four on-time rounds and late
       at 13,165 clocks in all five late rounds. SOLVE_CYCLES reads 13,165
       and 13,231 as specified, and every output sample of both beams matches
       the model

Lane errors and engine control in adaptive runs
-----------------------------------------------

The earlier adaptive tests ran their windows without partial beats, with gaps
only in the few cycles that ``adapt_gap_clear`` and ``adapt_gap_late`` place
after a window end. None of them wrote RUN while RUN was set, SINGLE with RUN
high, ENGINE_CTRL = 0 with a single window in flight, or WIN_INTERVAL while RUN
was set. Two tests in ``dv/tb/ayb_tb_control.svh`` drive these cases, and the
adaptive checker judges them.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - stimulus
   * - ``adapt_gap_mismatch``
     - 1
     - scenario ``adapt_i2`` with both beams adaptive, gaps at 100 and partial
       beats at 50 per mille from the first start request on, every partial
       beat with random payload. SINGLE is taken in a cycle with a partial beat,
       with a swap offset of 24,000 samples. The stream reaches that sample
       about 14,000 cycles after the window end, so the swap is on time only if
       the offset counts valid samples. Then RUN at interval 270 is taken in a
       gap cycle, with two solves at a swap offset of 28,800. Four lone partial
       beats on a gapless stream close the test
   * - ``adapt_meet_control``
     - 1
     - scenario ``adapt_i1`` with both beams adaptive and a swap offset of 0.
       RUN at interval 300, then RUN = 1 and RUN with SINGLE written 2,000
       cycles into the first window. WIN_INTERVAL 400 taken 5,012 cycles after
       the first start beat and 280 taken 4,624 cycles after the second. RUN
       cleared in the fourth window, then a SINGLE window with ENGINE_CTRL = 0
       written 5,000 cycles into it and 3,000 cycles into its solve

Model additions
~~~~~~~~~~~~~~~

* A WIN_INTERVAL write moves the pending window start, which stays counted from
  the previous start beat (*Solve and result*). The checker used to take the
  interval at each start beat, so a write counted only from the start after the
  next one. The specification gives no outcome for a write that puts the start
  behind the valid beats already counted, and the checker fails a run that
  makes one. In one run that is not kept as a test, WIN_INTERVAL 280 written
  25,003 beats after a start beat started the next window 21 beats later, on
  the next multiple of the snapshot period counted from that start beat.
* An abort in the middle of a window ends that window. The checker kept the
  window's solve open, so the configuration point of every later window waited
  for it, and the check crashed on the first window started after such an
  abort. No earlier test started a window after one.

Results
~~~~~~~

We built the testbench with ``make -j2 TB_JOBS=2 tb-build`` and ran each new
test alone. Because the checker changed, we then ran every adaptive entry of
``TB_TESTS`` with ``dv/tb/run_tests.py`` and two jobs, 65 runs with the two new
ones, on the RTL of that revision. All 65 pass with no KNOWN check. The
streaming entries were not rerun, because their model did not change.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - ``adapt_gap_mismatch`` passes with 28,915 checks in 92,970 cycles and
       ``adapt_meet_control`` with 29,033 in 105,979. Alone they took 17.7 and
       17.9 s of simulation and 12.5 and 14.6 s of checks in CPU time (user and
       system), on the shared machine at a load of about 13 on 8 cores
   * - gaps and partial beats
     - all three solves bit-exact, and 98,490 output samples of each beam
       compared. The swap of the SINGLE window is on time on its target sample,
       14,108 clocks after the window end, and the RUN swaps come 16,856 and
       16,788 clocks after theirs
   * - WIN_INTERVAL while RUN is set
     - the second window starts 25,600 cycles after the first (interval 400)
       and the third 17,920 cycles after the second (interval 280). Every solve
       is bit-exact
   * - RUN and SINGLE writes
     - RUN = 1 and RUN with SINGLE, written while RUN is set, neither restart nor
       stop the window. ENGINE_CTRL = 0 written with RUN low leaves the SINGLE
       window and its solve, which swap late at 13,165 and 13,231 clocks
   * - altered checkers
     - a copy of the checker that takes the interval at the start beat, as
       before, reports 819 misses on the ``adapt_meet_control`` log, and a copy
       whose checker and lane table take partial beats as valid beats reports
       907 on the ``adapt_gap_mismatch`` log. Neither copy is kept

Port status bits, a beam range fault and the deferred start
-----------------------------------------------------------

Port status bits in adaptive runs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptive checker used to compare neither the ELEM_SAT register nor the
LANE_MISMATCH, ELEM_SAT and BEAMb_OVERFLOW bits of INT_STATUS, so
``adapt_full`` and ``adapt_gap_mismatch`` read them unchecked. It now checks every
read of them at the cycles of the Interrupts table of the interface
specification:

* a partial beat on the lanes in cycle c shows from a read taken in c + 2,
* a saturating ingest sample of the valid beat in cycle c shows in INT_STATUS and
  in its element's ELEM_SAT bit from c + 5,
* a saturating output sample of the beat on the beam ports in cycle o shows in
  BEAMb_OVERFLOW from o + 1.

A clear taken in that cycle or later removes the event, and one taken in the
cycle before leaves it. The ingest saturation comes from the streaming model's
ingest (``Ingest``), the code that the ``saturation`` test uses. The output
saturation comes from the banks that the expected swaps make live, as in the
output comparison, with bank 0 holding zeros until the first swap. A sample
whose bank holds a word of either value, or whose ``tuser`` bank bit differs
from the expected one, leaves the bit open, and the bank mismatch fails the run
by itself. The checker also expects SOLVE_FAULT and BEAMb_FAULT clear in every
INT_STATUS read while no solve of the run has faulted.

Three tests now end with reads at these cycles, each in its own round:

* ``adapt_gap_mismatch`` puts four lone partial beats on an otherwise gapless
  stream. LANE_MISMATCH is read in the cycle after a beat and in the cycle after
  that, and it is cleared in those two cycles with a read afterwards.
* ``adapt_full`` switches element 0's calibration on in cycle c, with every
  other element's at 0, and reads INT_STATUS or ELEM_SAT in c + 4 or c + 5. The
  stimulus does not force that beat to saturate. The checker takes the
  saturation of every beat from the model, so a round whose first beat does not
  saturate checks a later set cycle instead.
* ``adapt_range_fault`` turns beam 0 manual after its solve, fills its shadow
  with weights of 32,767, zero exponent, shift and TTD, and swaps to it at an
  even index and back 64 beats later, twice. INT_STATUS is read in the cycle of
  the first output beat formed by that bank and in the cycle after it.

Normalization fault of one beam
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The beam fault cause 4 (exponent or shift out of range) was driven only by the
solver unit testbench. ``adapt_range_fault`` reaches it at the top level through
the registers with plant data. In scenario ``adapt_i1`` the solved exponent E is
-5, and beam 0 commits SH = 63 with its Eq kept, so SH - E is 68, over 47.
Beam 1 keeps its shift and solves the same window. The checker requires that
the model gives cause 4 on beam 0 and cause 0 on beam 1, with no shared fault,
so the stimulus cannot drift into a clean solve unnoticed.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - stimulus
   * - ``adapt_range_fault``
     - 1
     - scenario ``adapt_i1`` with both beams adaptive and a swap offset of
       28,800. Beam 0's CFG_SCALE is read and written back with SH = 63, and
       beam 0 commits again. One SINGLE window, then SOLVE_STATUS, INT_STATUS,
       both live banks after both swaps, and the outputs of both beams. Then
       the overflow rounds above on beam 0

The checker compares SOLVE_STATUS (cause 4 on beam 0, BEAM0_FAULT, no shared
fault), BEAM0_FAULT set with SOLVE_FAULT and BEAM1_FAULT clear, beam 0's live
bank bit-exact against the committed quiescent set with SH = 63, beam 1's live
bank against the solver model with its SINR and constraint residuals, and every
output sample of both beams.

Deferred window start
~~~~~~~~~~~~~~~~~~~~~

When RUN is set during the read-out of a single window, the interface
specification moves the start to the first valid beat after the read-out and
sets WINDOW_LATE, which reads set from 3 cycles after that beat. ``int_engine``
used to check only that WINDOW_LATE was set. It now reads INT_STATUS back to
back after the RUN write, takes the deferred start beat s from the WIN_END of
that window (the stream has no gaps, so an index gives its cycle) and checks
that:

* s is later than the cycle of the RUN write,
* the last read that saw WINDOW_LATE clear was taken before s + 3 and the first
  that saw it set in s + 3 or later,
* s is the beat in cycle c + 403, with c the window-end beat of the single
  window. The read-out runs in cycles c + 142 to c + 403 (*Windows and
  snapshots*), and a start deferred behind it takes the first valid beat from
  c + 403 on. The check first allowed 143 to 407 cycles, while the
  specification did not yet give the read-out cycles.

Results
~~~~~~~

We built the testbench with ``make tb-build TB_JOBS=2`` and ran each changed test
alone with ``dv/tb/run_tests.py``. Because the checker changed, we then ran
every adaptive entry of ``TB_TESTS`` with two jobs.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - ``adapt_range_fault``
     - passes with 16,027 checks in 34,221 cycles. SOLVE_STATUS gives cause 4
       on beam 0 and 0 on beam 1, both beams swap on time, 2,614 output samples
       of each beam match the model (128 saturated beats of beam 0 among
       them), and beam 1's SINR is 13.23 dB against 13.23 dB in double
       precision. BEAM0_OVERFLOW reads 0 in the cycle of the first saturated
       output beat and 1 in the cycle after it. Simulation and check took
       15.8 s of CPU time (user and system)
   * - ``int_engine``
     - passes on seeds 1 and 2. The deferred start beat is 403 cycles after the
       window-end beat, with RUN taken 6 cycles after it, and WINDOW_LATE is
       first seen by the read taken 408 cycles after it. The test took 42.1 and
       43.7 s of CPU time on seeds 1 and 2, against 41.1 and 41.0 s with the
       testbench before the change
   * - ``adapt_full``
     - passes on seeds 1 and 2 with 15,924 checks. INT_STATUS.ELEM_SAT and
       ELEM_SAT bit 0 read 0 four cycles after the calibration write and 1
       five cycles after it, so every round saturated in its first beat.
       16.2 and 16.5 s of CPU time on seeds 1 and 2
   * - ``adapt_gap_mismatch``
     - passes with 46,808 checks, against 28,915 in the run of *Lane errors
       and engine control in adaptive runs*.
       LANE_MISMATCH reads 0 in the cycle after a lone partial beat and 1 in the
       cycle after that, a clear in the cycle after the beat leaves it set and
       one a cycle later clears it. 28.0 s of CPU time
   * - all adaptive entries
     - 66 runs, all pass with no KNOWN check, in 1,207 s with two jobs and
       2,333 s of CPU time, with the checker and testbench of that revision
   * - altered checkers
     - altered copies of the checker, which are not kept. With the set cycle
       of LANE_MISMATCH moved to c + 1 or c + 3 they report 2 and 3 misses on
       the ``adapt_gap_mismatch`` log, with that of ELEM_SAT moved to c + 4
       or c + 6 two misses each on the ``adapt_full`` log, and with that of
       BEAMb_OVERFLOW moved to o or o + 2 one miss each on the
       ``adapt_range_fault`` log. Without the partial-beat events they report
       2,545 misses on an earlier ``adapt_gap_mismatch`` log, and without the
       ingest saturation events 899 on an earlier ``adapt_full`` log

Restart after an abort and the beams reported
---------------------------------------------

The interface specification now gives two more rules, each with one directed
test on seed 1. With the window-end beat in cycle c:

* A RUN or SINGLE write taken after an abort in cycles c + 1 to c + 402 starts a
  window at the first valid beat in the cycle of the write or later and sets no
  WINDOW_LATE, because the abort ended the read-out. Without an abort the start
  would wait for the beat in c + 403 (*Windows and snapshots*).
* Only the beams still taking part in the cycle in which the status is taken
  are reported. A beam whose ADAPTIVE is cleared after the window end and
  before that cycle reads cause 0 and sets no BEAMb_FAULT, even when its
  fallback was written and swapped (*Solve and result*).

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - stimulus
   * - ``adapt_abort_restart``
     - 1
     - scenario ``adapt_i1``, both beams adaptive, swap offset 0. A SINGLE
       window is stopped by ABORT taken in c + 1 and restarted by RUN in c + 4,
       the first cycle in which the next access can be taken. That window is
       stopped by a write of RUN = 0 in its own c + 1 and restarted by SINGLE
       in c + 4. After each restart ENGINE_STATUS is read in c + 7 and
       c + 200, and WIN_END and INT_STATUS just after it. The solve and swaps
       of the last window are collected
   * - ``adapt_leave_fault``
     - 1
     - scenario ``adapt_i2`` with the variant ``zero1``, whose beam 1 has an
       all-zero constraint column, so its Gram pivot fails. Both beams
       adaptive, swap offset 0, one SINGLE window. Beam 1's ADAPTIVE is cleared
       in c + 13,233, two cycles after its last write (where it swaps late to
       its fallback) and one cycle before the write phase ends. INT_STATUS,
       beam 1's BEAM_STATUS, SOLVE_STATUS and both banks of beam 1 are read
       back, and beam 0's swap is collected

The adaptive checker now takes the beams reported as those adaptive at the
window end whose first clear of ADAPTIVE after it is taken in or after the cycle
in which the status is taken. That is the cycle in which the write phase ends,
or t + 1 for an abort in t that brings the status forward. For any other beam
the expected SOLVE_STATUS has cause 0 and no BEAMb_FAULT bit, and its BEAMb_FAULT
event is dropped. SHARED_FAULT, NONFINITE, the pivot and SOLVE_FAULT are kept.
The checker already started a window at once after an abort. It does not model
ENGINE_STATUS, so ``adapt_abort_restart`` checks these reads itself against the
figures of the specification: ENGINE_STATUS must read WINDOW alone (0x1), and
INT_STATUS must not show WINDOW_LATE. The model self-test
(``make test-model-adaptive``) works seven cases of the reported beams by hand.

Results
~~~~~~~

We built the testbench with ``make tb-build TB_JOBS=2`` and ran the two tests
with ``dv/tb/run_tests.py``. Because the checker changed, we also ran the
adaptive tests that clear ADAPTIVE, abort or fault a beam on seed 1.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - ``adapt_abort_restart``
     - passes with 16,873 checks in 64,866 cycles. Each abort in c + 1 lets
       its window end, and WIN_END_LO reads the new index (0x7fc0 and then
       0xff48) in c + 10. The window started by RUN ends 16,320 cycles after
       the beat in c + 4, as WIN_END shows, and the window started by SINGLE
       starts at the beat in its c + 4, so its window sums, both solved banks
       and every output sample that follows match the model. ENGINE_STATUS
       reads 0x1 in c + 7 and c + 200 after both restarts, and INT_STATUS shows
       WINDOW_END and ABORT_DONE without WINDOW_LATE
   * - ``adapt_leave_fault``
     - passes with 1,124 checks in 32,893 cycles. The model gives causes 0 and
       2, beam 1 swaps late to its fallback on the beat of its last write, and
       its output samples match the fallback bank. SOLVE_STATUS reads 0, and
       BEAM1_FAULT and BEAM1_DISCARD stay clear
   * - CI time
     - the two tests took 19 s with two jobs and 29 s of CPU time together,
       simulation and check
   * - earlier tests, seed 1
     - ``adapt_beam1_fault``, ``adapt_range_fault``, ``adapt_clear_both``,
       ``adapt_clear_alone``, ``adapt_meet_abort_both``, ``adapt_meet_last``,
       ``adapt_dead``, ``adapt_abort``, ``adapt_meet_engine`` and
       ``adapt_meet_control`` pass with no KNOWN check, in 220 s with two jobs
       and 344 s of CPU time
   * - altered checkers
     - altered copies of the checker, which are not kept. One that reports
       every beam taking part, as the checker did before, and one that takes
       the status a cycle earlier, each give 7 misses on the
       ``adapt_leave_fault`` log (SOLVE_STATUS and BEAM1_FAULT). One that
       defers every start to 403 cycles after the last window end, also after
       an abort, gives a miss on the ``adapt_abort_restart`` log, because the
       window started by RUN has not ended when WIN_END_LO is read after the
       second restart

Exact cycles of the engine
--------------------------

The interface specification now gives the cycle of each engine event that the
adaptive checker used to leave open: the shadow write schedule and its shorter
form when a beam leaves, the shadow words that an abort leaves, reads in the
cycle after a swap beat, BEAM_STATUS.AUTO through a solve, the first cycle in
which each INT_STATUS bit reads set, when the engine is idle for a commit, and
the cycle in which each commit copy starts. The checker now holds every read to
these cycles. These rules replace the abort and COMMIT_BUSY rules of *End of a
solve of both beams* and the reads left open in *Status at exact cycles*.

Four new tests read the registers where the values change. Their tasks are in
``dv/tb/ayb_tb_commit.svh`` and ``dv/tb/ayb_tb_edges.svh``, and all four run the
scenario ``adapt_i3`` with beam 0 adaptive alone and beam 1 manual.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - stimulus
   * - ``adapt_commit_bound``
     - 1
     - three SINGLE windows, each with a commit of beam 0 that waits for the
       solve: taken during the window, 5,000 cycles before the solve ends and
       one cycle before it. No window follows. BEAM_STATUS is read back to
       back from 255, 256 and 257 cycles after the end of the solve in the
       three rounds, so every cycle from 255 to 263 is read once
   * - ``adapt_commit_gap``
     - 1
     - a lane gap of 400 cycles, with SINGLE and a commit of beam 0 written in
       its first cycles, so the window starts at the first beat behind the gap.
       The commit follows the SINGLE in the first round and comes before it in
       the second. BEAM_STATUS is read in every third cycle from 257 and 255
       cycles after the commit to the start beat
   * - ``adapt_commit_point``
     - 1
     - RUN at interval 470, so that each start beat comes 595 cycles after the
       end of the solve before and is the configuration point of the next
       solve. In three rounds a commit of beam 0 is taken 100 cycles before the
       start beat and BEAM_STATUS is read 260, 261 and 260 cycles after it. In
       the third round RUN is cleared one cycle after the start beat.
       SOLVE_CYCLES is read in the cycle after the first write phase ends
   * - ``adapt_status_edges``
     - 1
     - RUN at interval 270 with a zero swap offset, so that each solve ends at
       beam 0's last write, its late swap beat is in that cycle, and that end is
       the configuration point of the next solve. Beam 1 commits during each of
       six solves. INT_STATUS is cleared 100 cycles before each window end. Each
       pair of windows reads one set of registers in the cycle before each
       change and then in its first cycle. The first pair reads
       INT_STATUS.WINDOW_END, BEAM_STATUS at the swap, SOLVE_CYCLES and beam
       1's COMMIT_BUSY, the second AUTO after the window end, SWAP and LATE,
       SOLVE_DONE and BEAM1_COMMIT, and the third LIVE_W and COMMIT_BUSY.
       Beam 1 is made adaptive over an armed swap in the first window, and both
       beams leave the seventh solve, each write followed at once by an
       INT_STATUS read in the cycle from which ARM_CANCEL or DISCARD reads set.
       RUN is then cleared and INT_STATUS read in the cycle from which
       ABORT_DONE reads set

Checker rules
~~~~~~~~~~~~~

With the window-end beat in cycle c, a swap beat in cycle s and a request or
clear in cycle t, the adaptive checker now expects:

* The write phase from c + 13,101, one slot per beam with beam 0 first, weight i
  in the slot's cycle i and the scale with the TTD in cycle 64. A beam that
  leaves in its slot keeps the weights written up to the clear, and its slot ends
  two cycles later. SOLVE_CYCLES must equal the count of that schedule, also
  when a beam leaves, and for the four sets of beams the schedule gives the
  values of the table. A clear of beam 1 between beam 0's last write and its
  own first one ends the solve in the cycle of the clear.
* After an abort in cycle t, each shadow word written in t or earlier is new and
  every later one old. No word is left open.
* SOLVE_STATUS and SOLVE_CYCLES with the new values from the cycle after the
  write phase ends, and SOLVE_DONE, SOLVE_FAULT and BEAMb_FAULT from the cycle
  after that, or from t + 2 and t + 3 for an abort in cycle t between the end of
  the solve and the end of its write phase.
* Every INT_STATUS bit from the first cycle that *Interrupts* gives (s + 3 for
  SWAP and LATE, t + 3 for DISCARD and ARM_CANCEL, c + 3 for WINDOW_END, t + 4
  for ABORT_DONE, two cycles after a commit takes effect for BEAMb_COMMIT). A
  clear taken in that cycle or later removes the event, and one taken earlier
  does not. The earlier rule left every bit open for 24 cycles.
* LIVE, SHADOW_BUSY, the live registers and a manual beam's shadow registers
  with the old roles in s + 1 and the new ones from s + 2. AUTO set from c + 3
  up to s + 1 for a beam that takes part, or up to t + 1 after a clear of
  ADAPTIVE or an abort in t, so a beam that has just turned manual can still
  read AUTO set in the cycle after the clear.
* The engine busy for a commit while RUN is set (up to an abort), from the cycle
  after a window's start beat, and through the end of a solve and one cycle more
  if the solve made a shadow write. A SINGLE waiting for its start beat leaves
  the engine idle. A commit's copy starts in t + 1 when the engine is idle, one
  cycle after the engine becomes idle for a waiting commit, and four cycles after
  the start beat of a configuration point, or three after the write phase of
  the solve before if that ends later. An abort before that start moves it to
  t + 2, and no copy starts in the clear after reset. COMMIT_BUSY reads 1 up to
  256 cycles after the copy starts and 0 from the cycle after, and a pending
  configuration write is expected to be refused exactly while it reads 1.

A read that follows a write of the same host is taken in the third cycle after
it at the earliest, so for DISCARD and ARM_CANCEL only the first cycle in which
they read set can be read, and the tests read exactly that cycle.

To see that the new checks can fail, we checked the logs of the four tests again
with altered copies of the checker, which are not kept, each with one
figure moved by a cycle. Each of these gave at least one miss: the copy length
one cycle shorter or longer, the idle copy start one cycle later, the engine idle
in the cycle after the end of a solve that wrote, the write phase one cycle
later, the phase ending one cycle later, the copy after a configuration point at
the end of a solve one cycle later, the copy after a start beat one cycle
earlier and one later, the copy of a commit taken at a start beat and then met
by an abort one cycle later, the SWAP, WINDOW_END, SOLVE_DONE and
BEAM1_COMMIT bits one cycle earlier and one later, ABORT_DONE, DISCARD and
ARM_CANCEL one cycle later, AUTO from c + 2 and from c + 4, AUTO up to s and up
to s + 2, SHADOW_BUSY from s + 1, the live bank with the new roles in s + 1, and
SOLVE_STATUS and SOLVE_CYCLES from the cycle in which the phase ends. A copy
that treated a SINGLE waiting for its start beat as busy, as the checker did
before, gave 55 misses on ``adapt_commit_gap``. The word left by an abort in its
own cycle is read by ``adapt_meet_abort_both``, where a copy that took it as old
gave two misses. SOLVE_STATUS and SOLVE_CYCLES one cycle late gave a miss on
``adapt_commit_point``, which reads SOLVE_CYCLES in the first cycle in which the
first solve changes it. SOLVE_STATUS is never read where it changes, because
every solve of these tests has the same status word.

Results
~~~~~~~

We built the testbench with ``make tb-build`` (two jobs, 0.6 GB) and ran the
four tests with ``dv/tb/run_tests.py``. All four pass with no KNOWN check, so
the RTL meets every rule above where these tests read it. Together they took 61
s of simulation and 43 s of model checks in CPU time, on the shared machine at a
load of about 10 to 12.

Because the checker changed for every adaptive test, we also ran it on the port
logs of the other 63 ``adapt_*`` entries of ``TB_TESTS``, left by an earlier
passing run of ``make test`` on the same RTL and testbench sources. Two of those
tests simulated again with the new testbench gave byte-identical logs. All 63
pass with no KNOWN check, with 923,703 checks in 745 s of CPU time. The
streaming entries were not rerun, and the streaming model keeps the bounds of
*Streaming model* and its model additions.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - runs
     - ``adapt_commit_bound`` passes with 2,036 checks in 95,120 cycles (15 s
       of simulation), ``adapt_commit_gap`` with 20,782 in 64,938 (11 s),
       ``adapt_commit_point`` with 1,498 in 93,463 (14 s) and
       ``adapt_status_edges`` with 1,997 in 124,009 (21 s)
   * - commit waiting for a solve of beam 0 alone
     - in all three rounds COMMIT_BUSY reads 1 from 255 to 258 cycles after the
       end of the solve and 0 from 259 to 263, so the copy starts two cycles
       after the end as specified. The commit made during the window is used
       by the next solve, not by that window's
   * - commit while a SINGLE waits for its start beat
     - COMMIT_BUSY reads 1 at 257 cycles after the commit and 0 from 260
       cycles after it, through the rest of the 400-cycle gap and after the
       start beat. After the commit written before the SINGLE it reads 1 at 255
       cycles and 0 from 258. Both agree with the specified 1 up to 257 cycles
       and 0 from 258, and the solve of that window uses the new configuration
       in both rounds
   * - commit taken at a start beat as a configuration point
     - COMMIT_BUSY reads 1 at 260 cycles after the start beat and 0 at 261,
       so the copy starts four cycles after the beat. With RUN cleared one
       cycle after the beat it reads 0 at 260 cycles after the beat,
       so the abort moved the copy one cycle earlier, as specified. The two
       solves that follow the commits use the new configurations. SOLVE_CYCLES
       reads 13,165 in the cycle after the first write phase ends
   * - commit taken at the end of a solve as a configuration point
     - beam 1's COMMIT_BUSY reads 1 at 259 cycles after the end of the write
       phase and 0 at 260, and BEAM1_COMMIT reads clear one cycle before and
       set in the cycle that the specification gives
   * - status edges
     - WINDOW_END, SWAP, LATE, SOLVE_DONE, BEAM1_COMMIT, AUTO, LIVE,
       SHADOW_BUSY and LIVE_W read the old value one cycle before each change
       and the new one in its first cycle. ARM_CANCEL, both DISCARD bits and
       ABORT_DONE read set in their first cycle. SOLVE_CYCLES reads 0 in the
       cycle in which the first write phase ends

Exact cycles in the streaming model
-----------------------------------

The streaming model used to leave every INT_STATUS and ELEM_SAT bit open for 24
cycles after its event, COMMIT_BUSY open from 250 to 260 cycles after an idle
commit, and the bank roles, ARMED and SHADOW_BUSY open for a few cycles around
each swap. It now holds them to the cycles of the interface specification,
with the same rules as the adaptive checker. These rules replace the sticky
bit and commit rules in *Model additions* of *Register, interrupt and reset
tests*:

* Each event gives the first cycle in which its bit reads set, from the table
  in *Interrupts*: a partial beat and a saturating ingest sample from the lane
  beat, an output overflow from the output beat, SWAP and LATE from the swap
  beat, ARM_CANCEL and ABORT_DONE from the write, and BEAMb_COMMIT from the
  cycle in which the commit takes effect. The ELEM_SAT register follows
  INT_STATUS.ELEM_SAT.
* A clear taken before that cycle leaves the bit set, and one taken in it or
  later removes the event. Every read is compared, also just after an event or
  a clear.
* ``irq`` in the completing cycle of each access must equal the OR of the
  enabled bits as a read taken in that cycle sees them.
* With the engine idle, the copy of a commit taken in cycle t starts in t + 1,
  and no earlier than 256 cycles after the first cycle out of reset.
  COMMIT_BUSY reads 1 up to 256 cycles after the copy starts and 0 from the
  cycle after. Pending writes with a non-zero PSTRB and a second commit are
  expected to be refused exactly while it reads 1, and a CFG_QW or CFG_C read
  is taken in the first access cycle outside the clear and the copy.
* A read in the cycle after a swap beat sees the old roles of the banks
  (BEAM_STATUS.LIVE, the live and shadow registers) and ARMED still set, and
  one a cycle later the new roles. ARMED also reads set in the cycle after a
  write of ADAPTIVE that cancels the arm. SHADOW_BUSY reads high from 2 to 8
  cycles after each swap beat and low in every other cycle.

Once a write to ENGINE_CTRL has set RUN, SINGLE or ABORT, the model still
leaves the engine's own bits (WINDOW_END, SOLVE_DONE, SOLVE_FAULT, BEAMb_FAULT,
WINDOW_LATE), the COMMIT bits and the COMMIT_BUSY of later commits open, and
the SWAP, LATE and DISCARD bits and the banks of a beam that is adaptive while
the engine runs. Only ABORT_DONE
stays exact, because its cycle depends on the write alone. The adaptive
checker holds those bits in the adaptive tests, and ``int_engine``,
``abort_engine`` and the ``reset_solve`` tests check them in the testbench
within the bounds listed in *Register, interrupt and reset tests*.

Four new tests read the registers at these cycles or drive beam 1 alone into
the meeting points at the end of a solve. ``int_edges`` is in
``dv/tb/ayb_tb_edges.svh`` with ``adapt_status_change``, and
``adapt_meet_solve_end_beam1`` and ``adapt_meet_done_beam1`` run the tasks of
``adapt_meet_solve_end`` and ``adapt_meet_done`` with the solving beam as a
parameter.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - stimulus
   * - ``int_edges``
     - 1
     - every interrupt enabled and the lanes idle except for single beats. A
       partial beat, a beat with ingest saturation, swaps of each beam on time
       and late, and a swap of each beam to full-scale weights whose beat
       overflows, each followed by a read of INT_STATUS (or ELEM_SAT) in the
       cycle before its bit reads set and, in a second round, in that cycle.
       A clear of LANE_MISMATCH in the cycle before it reads set and in that
       cycle. Further swaps of each beam, each followed by one read of
       BEAM_STATUS 1, 2, 8 or 9 cycles after the swap beat, or of LIVE_W or
       SHADOW_W 1 or 2 cycles after it. ADAPTIVE set over an armed index of
       each beam, read in the first cycle of ARM_CANCEL. Idle commits of each
       beam met by a BEAM_STATUS read, a CFG_K write, a second commit and an
       INT_STATUS read one cycle before and in the first cycle of each change,
       and by a CFG_C read that waits for the copy.
       Two aborts with the engine idle, each read one cycle before and in the
       first cycle of ABORT_DONE
   * - ``adapt_status_change``
     - 1
     - scenario ``adapt_i2`` with the set in which beam 1's second constraint
       column is zero, RUN at interval 270 and a zero swap offset. Beam 1 takes
       part in the first and third solves and its own Gram solve faults, and
       it is manual at the second window end, so each of the three solves
       changes SOLVE_STATUS. It is read in the cycle after the first cycle of
       the first change, in the cycle before the second and in the first cycle
       of the third, and once more after the first two
   * - ``adapt_meet_solve_end_beam1``
     - 1
     - ``adapt_meet_solve_end`` with beam 1 solving alone, so the solve ends at
       beam 1's last write, two cycles later than beam 0's: commits taken one
       cycle before a solve ends, in the cycle in which the next one ends and
       one cycle after the third ends
   * - ``adapt_meet_done_beam1``
     - 1
     - ``adapt_meet_done`` with beam 1 solving alone: SINGLE one cycle before
       beam 1's last shadow write, in it and one cycle after it, ABORT one
       cycle before it and in it

Results
~~~~~~~

We built the testbench with ``make tb-build`` (two jobs) and ran the tests with
``dv/tb/run_tests.py`` on the shared machine at a load of about 10.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - streaming entries of ``TB_TESTS``
     - all 63 runs pass (798,665 checks, an earlier ``int_edges`` without the
       second commits and every seed included), with every cover point hit, in
       231 s of wall time for simulations and checks on two jobs
   * - ``int_edges``
     - passes with 1,973 checks in 10,240 cycles (2 s of simulation). Every bit
       reads clear in the cycle before the one that *Interrupts* gives and set
       in that cycle, ``irq`` is high in the completing cycle of each read
       taken one cycle early, a clear of LANE_MISMATCH in the cycle before it
       reads set leaves it set and one in that cycle clears it, and COMMIT_BUSY,
       the refusal of CFG_K and of a second commit and BEAMb_COMMIT change in
       the specified cycles. The CFG_C read is taken 258 cycles after the
       commit, in the first cycle after the copy. One cycle after a swap beat
       BEAM_STATUS shows the old LIVE with ARMED set and LIVE_W and SHADOW_W
       the old roles, one cycle later the new ones, and SHADOW_BUSY reads low
       1 and 9 cycles after the beat and high 2 and 8 cycles after it
   * - ``adapt_status_change``
     - passes with 639 checks in 66,505 cycles (10 s). SOLVE_STATUS reads
       0x00200004 (BEAM1_FAULT, beam 1 cause 2) in the cycle after the first
       change, 0x00200004 in the cycle before the second, 0x00000000 after it
       and 0x00200004 in the first cycle of the third, each as the adaptive
       checker expects
   * - ``adapt_meet_solve_end_beam1``
     - passes with 10,941 checks in 84,666 cycles (14 s). The commits taken one
       cycle before and in the cycle in which beam 1's solve ends are used by
       the next solve, and the one a cycle after waits for the point after
   * - ``adapt_meet_done_beam1``
     - passes with 1,625 checks in 150,498 cycles (20 s)
   * - time of the new tests
     - 46 s of simulation and 45 s of model checks in all (wall time of each
       run alone), 44 s of the checks for the three adaptive tests. A second
       run of the three adaptive simulations at a higher load took 60 s
   * - figures moved by a cycle
     - with copies of the model changed at run time and not kept, each of
       these gave at least one miss on the ``int_edges`` log: LANE_MISMATCH,
       ELEM_SAT, the overflow bits, SWAP and LATE, BEAMb_COMMIT and
       ABORT_DONE one cycle earlier and one later, ARM_CANCEL one later, the
       copy one cycle shorter and longer, ``irq`` one cycle earlier and later,
       the new roles of the banks one cycle earlier and later, and SHADOW_BUSY
       starting or ending one cycle earlier or later. ARM_CANCEL one cycle
       earlier gives none, because no read can follow the write sooner. With
       the adaptive checker's SOLVE_STATUS one cycle earlier or later,
       ``adapt_status_change`` gave one miss each. On
       the logs of the earlier streaming tests most of these changes gave no
       miss, because those tests read no register in the cycles around an
       event

Rules closed in the adaptive checker
------------------------------------

Checker rules
~~~~~~~~~~~~~

The adaptive checker left six rules of the interface specification open or
failed a run that reached them. It now holds each exactly, with the start beat
of a window in cycle s, its window-end beat in cycle c and a commit copy
starting in cycle k.

* WIN_INTERVAL (*Solve and result*). A write taken in cycle t applies from the
  beat on the lane ports in t. With n the count of the last valid beat before t,
  the start beat counting 0, the next start is the beat whose count is 64 times
  the new interval if that is more than n. Otherwise it is the first beat from t
  on whose count is a whole number of snapshot periods. The checker used to fail
  a run that made such a write. WIN_INTERVAL, SWAP_OFFSET and LOADING now also
  take a partial PSTRB write as the byte merge of *APB access*.
* Constraint RAM wait states (*APB access*). An accepted write to CFG_C or
  CFG_QW is taken in its first access cycle after the clear after reset (the
  first 256 cycles out of reset), never later. A read is taken in the first
  access cycle in which its beam's RAM is neither in that clear nor in a commit
  copy, which holds the RAM in cycles k to k + 256, with k from the commit rules
  that the checker already holds for COMMIT_BUSY. Reads are compared when the
  epoch ends, because a later abort can still move a copy start. Both models
  used to accept any read wait up to 515 and the adaptive checker any write wait
  up to 257, so a wait that the engine's own reads of the committed copies
  caused went unseen.
* WIN_END (*Windows and snapshots*). A WIN_END_LO read taken in c + 2 or later
  returns the new index and one taken in c + 1 or earlier the previous one, and
  WIN_END_HI returns bits 47:32 of the index that the last WIN_END_LO read
  returned. WIN_END_LO was left open in cycles c to c + 4, and WIN_END_HI was
  not compared.
* Commit requests (*Beam configuration*). A commit is refused with PSLVERR
  while the beam's COMMIT_BUSY is set, also while the copy of the earlier one
  runs, so a request in k + 256 is refused and one in k + 257 accepted. A write
  of 0 to CFG_COMMIT must be accepted. PSLVERR of a commit was not compared
  within 450 cycles of an earlier commit taking effect.
* Window start behind a read-out (*Windows and snapshots*). A start that would
  take a valid beat while a window is in flight or before c + 403 takes the
  first valid beat from c + 403 on, and WINDOW_LATE reads set from 3 cycles
  after that beat if a valid beat was passed over. An abort ends the read-out,
  so a restart after one is not deferred. The checker used to start the window
  at once. WINDOW_LATE is now compared in every INT_STATUS read, like the swap
  bits. No adaptive test sets RUN while a single window or its read-out is in
  flight, so no run reaches this rule of the checker. ``int_engine``, a
  streaming test, does, and its testbench now checks the deferred start beat in
  c + 403 exactly.
* ENGINE_STATUS (*Registers*, global block). WINDOW reads 1 from s + 2 to
  c + 141, READOUT from c + 142 to c + 403, SOLVE from c + 3 to the cycle before
  the solve ends and WRITE from the first cycle of the write phase to the last
  cycle of beam 1's slot, and every field reads 0 from two cycles after an
  abort until the next window starts. ENGINE_STATUS was not compared.

``make test-model-adaptive`` checks these rules on cases worked by hand from
the specification (``test_checker_rules``): the start beat for a write in the
cycle of the start beat, one beat after it, at and below the periods counted, a
read in the clear, before, in and after a copy and behind two copies in a row,
commits while an earlier one waits and in k, k + 256 and k + 257, WIN_END in
c + 1 and c + 2, a start in c + 402 and c + 403, and ENGINE_STATUS on both
sides of each change of one solve and of an abort.

Test
~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - stimulus
   * - ``adapt_interval_behind``
     - 1
     - scenario ``adapt_i3`` with beam 0 adaptive alone, a zero swap offset and
       RUN at interval 563. WIN_INTERVAL 270 is written three times between two
       window ends: in the cycle of the beat that 270 periods make the start
       beat, one beat after that beat, and 20 beats into the 301st period after
       the interval was raised to 1023. The interval is raised to 563 and then
       to 1023, 1,000 cycles into the first two new windows. CFG_C and CFG_QW of
       both beams are read back to back for 700 cycles after the first start
       beat, while the engine loads its committed copies, from 30 cycles before
       to 900 cycles after the start of the first copy of beam 0, and after the
       second copy up to 800 cycles from its start. Beam 0 commits a new set
       during each of the first three windows, so each copy starts three cycles
       after the write phase of a solve. Further commits of beam 0 are requested
       100 and 256 cycles after the second copy starts and 257 cycles after the
       third starts. WIN_END_LO and WIN_END_HI are read twice after each window
       end, from c + 1 after the first and third ends and from c + 2 after the
       second and fourth. The counter is preset to 0x1234_0000_0000 before the
       third end, so its pair of reads in c + 1 returns the previous index
       while the new one has other high bits. ENGINE_STATUS is read on either
       side of the cycles in which its fields change: s + 1 and s + 2,
       c + 141, c + 142, c + 403 and c + 404, the cycle before the write phase
       and its first cycle, the cycle before the solve ends and the cycle in
       which it ends, and the last cycle of beam 1's slot and the cycle after it. RUN
       is cleared after the fourth

Results
~~~~~~~

We built the testbench with ``make tb-build TB_JOBS=2`` and ran
``adapt_interval_behind`` and ``int_engine`` with ``dv/tb/run_tests.py``.
Because the checker changed for every adaptive test, we also ran every other
``adapt_*`` entry of ``TB_TESTS`` on seed 1 with two jobs, and then checked
their port logs again with the final checker. Those runs used the testbench
before this change, which drives these tests the same way, because only
``adapt_interval_behind`` and ``int_engine`` changed. ``make
test-model-adaptive`` passes.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result
   * - ``adapt_interval_behind``
     - passes with 2,261 checks in 73,197 cycles, in 31 s of wall time for
       simulation and check. The windows start 17,280, 17,344 and 19,264 beats
       after the start before, as the rule gives, and the WIN_END reads and the
       results of the three solves agree with those starts. WIN_END_LO reads
       the previous index in c + 1 and the new one in c + 2, and WIN_END_HI
       follows the WIN_END_LO read before it across the preset. Of 472
       constraint RAM reads, the one that met a copy waited for its end (252
       wait states) and every other one took 2, also while the engine loaded
       its committed copies. The commits 100 and 256 cycles into the second
       copy are refused, and the one 257 cycles after the third copy starts is
       accepted. All 12 ENGINE_STATUS reads agree with the table
   * - ``int_engine``
     - passes on seeds 1 and 2. The deferred start beat is in c + 403, with RUN
       taken in c + 6, and WINDOW_LATE is first seen by the read taken in
       c + 409
   * - tests added on main alongside
     - ``adapt_status_change``, ``adapt_meet_solve_end_beam1``,
       ``adapt_meet_done_beam1``, ``adapt_leave_fault`` and
       ``adapt_abort_restart`` pass with this checker on seed 1, with no KNOWN
       check. In ``adapt_abort_restart`` the checker now also holds the
       restart in c + 4 after an abort in c + 1, with no deferral and no
       WINDOW_LATE, and its four ENGINE_STATUS reads
   * - other adaptive entries
     - 46 runs, all pass with no KNOWN check. With the final checker, merged
       with the reported beams from main, their logs give 992,813 checks in
       986 s of CPU time. Only
       ``adapt_fallback_qw``, ``adapt_commit_rules`` and
       ``adapt_partial_update`` read the constraint RAMs (16 reads, each with 2
       wait states). No other test requests a commit while COMMIT_BUSY is set
       after an earlier commit has started its copy. ``adapt_abort``,
       ``adapt_meet_abort_both``, ``adapt_meet_control`` and ``adapt_reset``
       read ENGINE_STATUS 87 times, with SOLVE or WRITE set or 0
   * - altered checkers
     - copies of the checker kept outside the repository, each with one rule
       moved, run on the log of ``adapt_interval_behind``. Every copy gave at
       least one miss: the RAM held for 256 or 258 cycles, no read delayed by
       a copy, the window started one period later, the beat of the write
       counted as passed, the window started at the first beat after a write
       behind the count, WIN_END from c + 1 or c + 3, WIN_END_HI not latched,
       COMMIT_BUSY up to k + 255 or k + 257, a commit refused only while an
       earlier one waits, WINDOW from s + 1 or s + 3, READOUT up to c + 402 or
       c + 404, SOLVE up to the end of the solve, and WRITE one cycle later

Covariance estimator unit test
------------------------------

``make test-cov`` runs ``ayb_cov`` alone (``dv/unit/cov``). The testbench drives
valid beats with gaps, one hashed snapshot vector per beat (full-scale corners in
one window), the engine commands and a solver model that reads the rows of each
hand-over in random order and at a random rate and then releases it. It logs
every beat, command and estimator event. ``cov_expect.py`` replays the window rules
of the interface specification on that log and rebuilds the sums of every window
as exact integers with NumPy, so no expected value comes from the design.

The scenario contains:

* a single window with a counter preset and the counter wrap, RUN at the shortest
  interval, a full-scale window and a release late enough to defer the next start;
* an abort in the middle of a window, and SINGLE and RUN in the cases where they
  are ignored;
* an abort during a read-out after some rows were read, and aborts 7 and 111
  cycles after the window-end pulse (early and late in the last pass), each
  followed at once by a SINGLE window;
* a reset in the middle of a RUN window, during a last pass and during a read-out,
  each followed by a SINGLE write and a valid beat in the first cycle out of
  reset.

The script checks the window starts, the window ends with their counter index,
the late starts and the window-active level. Every row read must equal the exact
sum, arrive two cycles after its request and be read exactly once in a read-out
that was released. While reset is asserted every estimator output must be low.
The last write-back of every handed-over window must be at most 144 cycles after
its window-end beat was on the ports, and ``cov_win_ready`` must rise exactly 142
cycles after that beat (``HANDOVER`` of 141 in the script counts to the cycle
before). The run fails unless each disturbance above happened and was
followed by a window whose read-out completed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result (``make test-cov``, seed 7)
   * - checks
     - 1,454 pass, none fail
   * - read-outs
     - 12 handed over, 10 released, one cut by an abort and one by a reset;
       every row read was exact
   * - last pair
     - last write-back 140 to 141 cycles after the window-end beat in all 12,
       against 144

Solver unit test
----------------

``make test-solver`` builds ``ayb_solver`` with its testbench (``dv/unit/solver``)
once and runs it twice. The first run holds the cases listed in *Weight solver*
(section Verification). The second (``run_solver.py --set corner``) holds
covariances and constraints that are built to fail at a chosen index or in one
beam's own solve, with clean solves of smaller K or of one beam alone after
several of them. It starts from random power-up state
(``+verilator+rand+reset+2`` with seed 3), and the cases run back to back, so
every case also starts from the state that the case before it left.

Every solve of both runs is checked against the bit-accurate model: the status
word, the 64 weights and the exponent of each beam, the fallback to the committed
quiescent set, and SOLVE_CYCLES against the specified value of the beams taking
part, less the 12 clocks by which the testbench hands over earlier, plus the held
cycles. A beam that solves is also checked against SciPy and against its
constraints. Each corner case further checks that the model still gives the pivot
index and beam causes that the case was built for, so that a change of the model
or of the generator cannot turn a fault case into a clean one unnoticed.

The diagonal update and the right-hand-side row of index p belong to lane p mod 8,
so rows 7, 15, ..., 63 are the last lane's, and row 63 is also the last sweep.
The matrices are built in three ways:

* a dead tap, whose snapshot column is zero, gives an exactly zero pivot at its
  index with zero loading, and every update of that row is zero;
* a cleared diagonal entry with the row kept gives a negative pivot at that
  index, reached only through the updates of the earlier sweeps;
* a growth block on rows 0..31 (L' D L'^H with -8 below the diagonal of L' and D
  = 2^20) factors exactly, but a constraint on those rows overflows its own
  substitution. The other rows hold a window covariance and do not couple to the
  block, so a beam whose constraints lie on rows 32..63 solves normally.

.. list-table::
   :header-rows: 1
   :widths: 40 32 28

   * - case
     - settings
     - built for
   * - K 4 on both beams, then K 2 on beam 0 and K 1 on beam 1
     - LOADING 2^20
     - clean solves, stale columns k >= K left in the store
   * - dead tap 0
     - zero loading
     - shared fault, pivot 0
   * - dead tap 63, random holds on beam 1
     - zero loading
     - shared fault, pivot 63
   * - K 4 on both beams after the fault at 63
     - new constraints on both beams
     - clean solve
   * - dead tap 31
     - zero loading
     - shared fault, pivot 31
   * - cleared diagonal 31
     - LOADING 2^10
     - shared fault, pivot 31
   * - cleared diagonal 63
     - zero loading
     - shared fault, pivot 63
   * - cleared diagonals 39 and 63
     - LOADING 2^8
     - shared fault, pivot 39
   * - dead tap 63, beam 1 alone
     - zero loading
     - cause 1 on beam 1, 0 on beam 0
   * - dead tap 7, beam 0 alone
     - zero loading
     - cause 1 on beam 0, 0 on beam 1
   * - growth block, beam 0 K = 1 on row 31
     - beam 1 K = 2 on rows 32..63
     - non-finite back substitution, cause 3 on beam 0 only
   * - growth block, beam 1 K = 2 on rows 30 and 31, random holds on beam 1
     - beam 0 K = 3 on rows 32..63
     - cause 3 on beam 1 only
   * - growth block, beam 1 K = 2 with a column on row 0
     - beam 0 as before
     - overflow of beam 1's Gram sums, cause 2 on beam 1 only
   * - K 1 on beam 1 after its overflow
     - window covariance
     - clean solve
   * - beam 1 K = 3 with column 1 zero, beam 0 K = 4
     - LOADING 2^20
     - cause 2 on beam 1 only, Gram pivot 1
   * - beam 0 K = 4 with column 3 zero, beam 1 K = 4
     - LOADING 2^20
     - cause 2 on beam 0 only, Gram pivot 3
   * - abort 12,990 clocks after the hand-over, in the bank writes, then K 1 on
       both beams
     - LOADING 2^20
     - no write after the abort, then a clean solve
   * - reset 10,000 clocks after the hand-over, in the last sweeps, then K 2 and 3
     - configuration written again after the reset
     - solver idle after the reset, then a clean solve
   * - growth block with beam 0 alone (K = 2 on rows 29 and 31), then beam 1
       alone
     - window covariance for the second
     - cause 3 on beam 0, then a clean solve of beam 1
   * - growth block with beam 1 alone (K = 1 on row 31), then beam 0 alone
     - random holds on beam 1 in the first
     - cause 3 on beam 1, then a clean solve of beam 0

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - item
     - result (``make test-solver``)
   * - checks
     - 193 and 280 pass in the two runs, none fail
   * - SOLVE_CYCLES in the corner run
     - 13,153 with beam 0 alone, 13,155 with beam 1 alone, 13,219 with both,
       13,171 with beam 1 alone and 16 held cycles and 13,237 with both and 18
       held cycles, each equal to its expected value

At the top level, ``adapt_dead_first``, ``adapt_dead_last`` and
``adapt_beam1_fault`` (see *Adaptive tests*) take the same faults through the
estimator and the register file. We ran them with ``dv/tb/run_tests.py`` and two
jobs on seeds 1 and 2, and all 6 runs pass. The model and the design agree on a
shared fault at pivot 0 with element 0 dead and at pivot 60 with element 15 dead,
on cause 2 for beam 1 alone while beam 0 solves, and on SOLVE_CYCLES of 13,231
with both beams and 13,167 with beam 1 alone.

We ran ``make test-solver``, the new top-level tests and every other adaptive
top-level test (each ``adapt_*`` test, ``int_engine`` and the three
``reset_solve`` tests, 34 tests on seeds 1 and 2, 68 runs) on the RTL before and
after the column buffers were rebuilt so that each entry is written by the lane
that owns it. Both runs of ``make test-solver`` and all 68 top-level runs pass on
both. Before the rebuild, the corner run was checked with its first 21 cases
(242 checks), and the last four cases were added afterwards and pass on both.
On the RTL with both the rebuilt column buffers and the registered ADAPTIVE
clear, ``make test-solver`` (193 and 280 checks) and 14 runs of
the top level (the three new tests, ``adapt_kseq``, ``adapt_dead``, ``int_engine``
and ``reset_solve`` on seeds 1 and 2) were run again, and all pass. The other
adaptive tests were not run again on that revision.

Register header
---------------

``make header-check``, a part of ``make test``, checks ``sw/ayb_regs.h`` against
the register map. ``sw/check_header.py`` reads every localparam of
``ayb_regmap.vh``, and those of ``ayb_params.vh`` whose names the header also
defines, and builds a C program with the header under GCC (``-std=c99 -Wall
-Werror``). The program prints each of those names and the address helpers
(``AYB_ELEM_ADDR``, ``AYB_BEAM_ADDR``, ``AYB_BEAM_WORD_ADDR`` and
``AYB_BEAM_CFG_C_ADDR``) for every element, for the first, second and last word
of SHADOW_W, CFG_QW and CFG_F and for the first and last word of each CFG_C
column on both beams, and the script compares every value with the one it
computes from the include files. A missing name, a different value, a line of
an include file that it cannot parse, a compile error or a missing compiler
fails the target. Header macros without a localparam of the same name (the
reset values of SWAP_OFFSET, BEAM_STATUS and CFG_K, ``AYB_INT_ALL`` and the field
macros ``AYB_SOL_ST_PIVOT``, ``AYB_SOL_ST_CAUSE``, ``AYB_SCALE`` and ``AYB_CPLX``)
are not compared.

Column buffer schedule checks
-----------------------------

The column buffers place every lane result by its tag alone, and most of their
entries have one lane as their only writer (*Weight solver*, section Column
buffers). The schedule that makes this safe is asserted by four checkers in
``dv/checkers/ayb_solver_chk.sv``. They are bound in every build that holds the
solver RTL, so they run in ``make test-solver`` and in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 34 18 48

   * - property
     - checker, bound to
     - rule
   * - ``a_column_result_owned``, ``a_column_load_owned``
     - ``ayb_solver_colbuf_chk``, ``ayb_solver_colbuf``
     - a pivot-column result, and a load of column 0, comes from the lane that
       keeps its distance from the pivot
   * - ``a_row_result_owned``, ``a_gram_result_owned``, ``a_scaled_z_owned``
     - ``ayb_solver_colbuf_chk``
     - a diagonal, scaled-row, Gram or scaled-Z result comes from the lane that
       owns its row (index mod 8, Gram index below 20, zq[c] from lane c)
   * - ``a_diag_read_owned``, ``a_gram_read_owned``, ``a_z_read_owned``
     - ``ayb_solver_colbuf_chk``
     - a lane reads D, the Gram sums and the next Z only in its own rows
   * - ``a_pivot_row_one_lane``, ``a_pivot_diag_one_lane``
     - ``ayb_solver_colbuf_chk``
     - at most one lane per cycle returns a pivot-row result or the diagonal of
       the next pivot
   * - ``a_t_one_writer_per_row``
     - ``ayb_solver_colbuf_chk``
     - no row of T has two writers in one cycle, counting the lanes and the
       port of the back-substitution and write units
   * - ``a_t_read_one_beam``
     - ``ayb_solver_colbuf_chk``
     - all lanes that read T in a cycle read the same beam
   * - ``a_a_nxt_read_not_pivot``, ``a_a_cur_read_not_pivot``
     - ``ayb_solver_seq_chk``, ``ayb_solver_seq``
     - no issued operation takes entry 0 of either pivot column, which the
       buffers return as zero
   * - ``a_pivot_holds_in_flight``
     - ``ayb_solver_seq_chk``
     - the pivot index does not change while an operation of the lane is issued
       or in the lane pipeline, because the buffers place a result by its offset
       from the pivot when it lands
   * - ``a_result_after_pipe``, ``a_result_tag_after_pipe``
     - ``ayb_solver_lane_chk``, ``ayb_solver_lane``
     - every issued operation returns with its tag exactly 12 cycles later,
       unless a flush comes in between
   * - ``a_one_command``, ``a_command_when_quiet``,
       ``a_pivot_moves_with_sweep``, ``a_pivot_in_range``
     - ``ayb_solver_sched_chk``, ``ayb_solver``
     - the control gives at most one lane command per cycle (sweep, T = Z g or
       back substitution), only after the sequencers and the back substitution
       have been idle with no command for 12 cycles, changes the pivot index
       only with a sweep start and keeps it at or below 64

The last two groups are the lane model and the assumptions of the schedule proof
(see *Formal verification*).

Checker faults
~~~~~~~~~~~~~~

Every assertion above has a deliberate test bug that must make it fire: a
one-line fault in a copy of the RTL, never in the product. The rows are kept in
``dv/mutants/checker_faults.tsv`` in the format of the mutant table, with the
assertion in the note. ``make mutants-checkers`` runs them outside CI with the
mutant runner (see *Mutation test*): it runs ``make test-solver`` on the
unchanged RTL first, then each row in its own copy under
``build/mutants/checker_faults``, one at a time with two compile jobs.

A fault often breaks several assertions in one cycle, and the simulator reports
only the first of them when it stops at the first failure. The simulations of a
row therefore run on until 500 assertions have failed
(``+verilator+error+limit+500``), and the row counts only when its own assertion
is among those that failed in the first cycle in which any assertion failed. A
row is listed as ``other-kill`` when its assertion is not among them or when its
test fails with no assertion, and as ``undecided`` when its simulation ends
within that first failing cycle. Both fail the target. A normal ``make
test-solver`` still stops at the first assertion failure.

.. list-table::
   :header-rows: 1
   :widths: 6 14 27 27 26

   * - row
     - file
     - old text
     - new text
     - assertion, result
   * - A01
     - ``ayb_solver_seq.v``
     - ``tag_idx = seq_range[0] ? mat_t : mat_q;``
     - ``tag_idx = seq_range[0] ? mat_q : mat_t;``
     - ``a_column_result_owned``, fires
   * - A02
     - ``ayb_solver_load.v``
     - ``load_a_idx[6*lane+:6] = wr_dist;``
     - ``load_a_idx[6*lane+:6] = wr_dist + 6'd1;``
     - ``a_column_load_owned``, fires
   * - A03
     - ``ayb_solver_seq.v``
     - ``tag_idx = acc_idx;``
     - ``tag_idx = acc_idx + 6'd1;``
     - ``a_row_result_owned``, fires
   * - A04
     - ``ayb_solver_seq.v``
     - ``tag_idx = {1'b0, gram_e};``
     - ``tag_idx = {1'b1, gram_e};``
     - ``a_gram_result_owned``, fires
   * - A05
     - ``ayb_solver_seq.v``
     - ``tag_idx = LANE_ID;``
     - ``tag_idx = LANE_ID + 6'd1;``
     - ``a_scaled_z_owned``, fires
   * - A06
     - ``ayb_solver_seq.v``
     - ``tag_aux = (seq_state == ST_A_RHS);``
     - ``tag_aux = (seq_state != ST_A_RHS);``
     - ``a_pivot_row_one_lane``, fires
   * - A07
     - ``ayb_solver_seq.v``
     - ``tag_aux = (seq_state == ST_A_DIAG);``
     - ``tag_aux = (seq_state != ST_A_DIAG);``
     - ``a_pivot_diag_one_lane``, fires
   * - A08
     - ``ayb_solver_seq.v``
     - ``tag_idx = row_p;``
     - ``tag_idx = {row_p[5:3], 3'd0};``
     - ``a_t_one_writer_per_row``, fires
   * - A09
     - ``ayb_solver_seq.v``
     - ``acc_beam = seq_beam;``
     - ``acc_beam = seq_beam ^ LANE_ID[0];``
     - ``a_t_read_one_beam``, fires
   * - A10
     - ``ayb_solver_seq.v``
     - ``acc_idx = (seq_state == ST_A_DIAG) ? seq_piv_q[5:0] : row_p;``
     - ``acc_idx = (seq_state == ST_A_DIAG) ? row_p : seq_piv_q[5:0];``
     - ``a_diag_read_owned``, fires
   * - A11
     - ``ayb_solver_seq.v``
     - ``acc_idx = {1'b0, gram_e};``
     - ``acc_idx = {1'b1, gram_e};``
     - ``a_gram_read_owned``, fires
   * - A12
     - ``ayb_solver_seq.v``
     - ``x_idx = LANE_ID;``
     - ``x_idx = LANE_ID + 6'd1;``
     - ``a_z_read_owned``, fires
   * - A13
     - ``ayb_solver_seq.v``
     - ``y_idx = acc_idx;``
     - ``y_idx = acc_idx - 6'd1;``
     - ``a_a_cur_read_not_pivot``, fires
   * - A14
     - ``ayb_solver_seq.v``
     - ``x_idx = {seq_scale_row, LANE_ID[2:0]};``
     - ``x_idx = {seq_scale_row - 3'd1, LANE_ID[2:0]};``
     - ``a_a_nxt_read_not_pivot``, fires
   * - A15
     - ``ayb_solver_ctrl.v``
     - ``localparam [4:0] DRAIN = 5'd14;``
     - ``localparam [4:0] DRAIN = 5'd4;``
     - ``a_pivot_holds_in_flight``, fires with ``a_command_when_quiet``
   * - A16
     - ``ayb_solver_ctrl.v``
     - ``ctl_drain <= ctl_drain - 5'd1;``
     - ``ctl_drain <= ctl_drain - 5'd2;``
     - ``a_command_when_quiet``, fires
   * - A17
     - ``ayb_solver_ctrl.v``
     - ``ctl_gram_clear <= 1'b1;``
     - ``ctl_tzg_start <= 1'b1;``
     - ``a_one_command``, fires
   * - A18
     - ``ayb_solver_ctrl.v``
     - ``ctl_advance <= 1'b1;``
     - ``ctl_piv <= ctl_piv + 7'd1;``
     - ``a_pivot_moves_with_sweep``, fires
   * - A19
     - ``ayb_solver_ctrl.v``
     - ``if (ctl_piv == N_7) begin``
     - ``if (ctl_piv == N_7 + 7'd1) begin``
     - ``a_pivot_in_range``, fires
   * - A20
     - ``ayb_solver.v``
     - ``.seq_piv        (ctl_piv),``
     - ``.seq_piv        (ctl_piv ^ {6'd0, ctl_scale_go}),``
     - ``a_pivot_holds_in_flight``, fires
   * - A21
     - ``ayb_solver_lane.v``
     - ``localparam integer PIPE = AYB_FP_CMSUB_LAT + 1;``
     - ``localparam integer PIPE = AYB_FP_CMSUB_LAT + 2;``
     - ``a_result_after_pipe``, fires
   * - A22
     - ``ayb_solver_lane.v``
     - ``lane_tag_pipe[0]   <= op_tag;``
     - ``lane_tag_pipe[0]   <= op_tag ^ 13'h1000;``
     - ``a_result_tag_after_pipe``, fires

Rows A01 to A08 fire the write-side assertions of the column buffer checker and
A09 to A12 its read-side ones. A13 to A22 are for the assertions added with
these rows. A16 is the fault of M03 in the mutant table, which the solver unit
test already kills, and here it must fire ``a_command_when_quiet``.

A15 shortens both drains of the control to four cycles, because ``DRAIN`` sets
the sweep drain and the T = Z g drain. The control then starts the next sweep
and moves the pivot while results of the last sweep are still in flight. The
control moves the pivot only with a sweep start, so ``a_command_when_quiet``
fails in the same cycle as ``a_pivot_holds_in_flight``, which fails in all eight
sequencers. In simulation the pivot hold follows from the command rules, because
a sequencer's ``seq_done`` is low while it issues. A20 shows the assertion
alone. It changes the pivot index at the sequencers' input for one cycle, when
the pivot scaling starts in the middle of a sweep, while the control and the
column buffers keep the true index.

We ran all 22 rows in one ``make mutants-checkers`` run, with the checkers and
the runner as committed. The baseline (``make test-solver`` on the unchanged
RTL) passed with 193 and 280 checks, and all 22 rows fire their assertion in
the first failing cycle. A15 is the only row in which another assertion fails
in that cycle. A row took 41 to 130 s. A16 and A17 ended below the limit, with
17 and 18 assertion failures and failed solver checks, and every other row
stopped at 500 failures.
``make test-top TB_TESTS=adapt_sinr1:1`` passed with 9,534 checks and no
assertion, and so did ``adapt_abort``, ``adapt_reset``, ``reset_solve``,
``abort_engine``, ``adapt_kseq`` and ``adapt_dead`` on seed 1. The checkers are
bound in every top-level build, so every later run of ``make test`` runs them in
every top-level test. No single run of ``make mutants-checkers`` over all 22
rows with the present checkers has been made.

Gate-level tests
----------------

The whole block is 7.0 million cells after synthesis, far more than the
simulator can hold as one flat netlist, so we test the netlist one unit at a
time. ``make gate-test-<unit>`` puts the synthesized netlist of one unit into the
top-level testbench, with the rest of the block in RTL, and runs one test with
the same checks as ``make test-top``. ``make gate-test`` does every unit, and
``make gate-test-solver-parts`` runs the solver's parts one at a time with the
rest of the solver in RTL. The targets run outside CI, after ``make synth`` has
written the netlists.

Each build goes through these steps in its own folder ``$(BUILD)/gate/<unit>``:

* ``syn/stitch.sh`` joins the netlists of the unit's parts. A module that is
  repeated in the unit (the tap product and the combiner lane, the ingest
  calibration and alignment line, the covariance MAC, the solver lane) has one
  netlist of its own.
* Yosys flattens each module down to its standard cells but keeps the repeated
  ones as modules. ``dv/gate/cell_functions.py`` then writes every cell as one
  assignment of the function that its ASAP7 Liberty model gives (RVT, typical
  corner), and every flop as one always block. Yosys's own Liberty import takes
  a cell apart into single gates and doubled the peak memory of a build. In a
  one-off check, not kept as a target, Yosys proved the 56 combinational cell
  types in use equal to its own Liberty import, and a planted change was
  caught. The two flop types were checked by reading them. The RAM macros are
  the behavioural models in ``dv/gate``, which use the RTL's own RAM models.
* Verilator compiles each repeated module once into a library, bottom up, and
  the unit's instances call that one model. Verilator expands every instance of
  a module that it compiles itself, and one combiner lane with its 64 tap
  products ran past 7 GB that way. The build fails if a repeated module is also
  compiled into the testbench.
* Verilator builds the testbench from the unit's netlist, the libraries, the RTL
  of the other units and the checkers, under a memory cap (``GATE_MEMORY_GB``,
  7 GB by default, 5 GB while a layout runs) and a time limit of 45 minutes.
* ``dv/tb/run_tests.py`` runs the unit's test and checks its log with the
  model.

A target fails on a missing netlist, a Yosys or Verilator error, a build past
its memory cap or time limit, a simulation error or time-out (2 hours) and any
model mismatch. The ``.time`` files in the unit's folder hold the time and peak
memory of every build step. What ran, and from which RTL, is listed in the
README and the *Known issues* list.

We do not use the platform's Verilog cell models in Verilator. Their flops are
built from user-defined primitives, and in Verilator 5.052 a primitive's output
changes at once on the clock edge, so two such flops in a row pass data in one
clock. With those models the weight-bank netlist failed ``swap_manual`` on
``a_bvalid_needs_beat``, and the same netlist passes with the Liberty functions.
``make gate-reset`` runs in Icarus Verilog and still uses the platform models.

Checkers bound inside the unit look at nets that synthesis renames or removes,
so their binds are dropped from that unit's build. The list of dropped binds is
written to ``dropped_binds.txt``. The checkers bound to ``ayb_top``
(``ayb_port_chk`` and ``ayb_reset_mirror_chk``) stay in the build of every
other unit. In the build of the top's own netlist only ``ayb_port_chk``, which
reads the ports alone, stays.

The solver's eight sequencers (``ayb_solver_seq``) differ only in their
``LANE`` parameter, and the part flow maps a module once. Each ``LANE`` value is
therefore mapped as a part of its own (``ayb_solver_seq_lane0`` to
``ayb_solver_seq_lane7``), whose module is renamed after synthesis. In
``make gate-test-ayb_solver_seq`` and ``make gate-reset-ayb_solver_seq`` the
glue module ``dv/gate/ayb_solver_seq.v`` takes the place of the RTL and
instantiates the netlist of its ``LANE``. It is build glue, not product RTL.
``ayb_solver_seq_chk`` reads only the sequencer's ports, so it stays bound to
the glue and runs at gate level.

The solver's own logic outside its parts (the loading ratio register and the
selects between parts) is mapped alone as ``ayb_solver_shell``, with every
sub-module a black box that stays RTL in both checks. The stitch keeps the
``LANE`` and ``TAG_W`` parameters on the shell's instances of the sequencers
and lanes. ``ayb_solver_chk`` reads only the solver's ports, so it stays bound
to the shell, while ``ayb_solver_sched_chk`` is dropped. Both targets map their netlists when they are
missing, and both are part of ``make gate-test-solver-parts`` and
``make gate-reset-solver-parts``.

.. list-table::
   :header-rows: 1
   :widths: 18 20 62

   * - unit
     - test
     - checkers left out
   * - ``ayb_top``
     - ``random_config`` seed 1
     - ``ayb_reset_mirror_chk``
   * - ``ayb_regs``
     - ``regs_strobe`` seed 1
     - ``ayb_regs_chk``, ``ayb_regs_mirror_chk``
   * - ``ayb_presteer``
     - ``random_config`` seed 1
     - ``ayb_presteer_chk``
   * - ``ayb_wbank``
     - ``swap_manual`` seed 1
     - ``ayb_wbank_chk``, ``ayb_wbank_mirror_chk``
   * - ``ayb_ingest``
     - ``random_config`` seed 1
     - ``ayb_ingest_chk``, ``ayb_ingest_align_chk``
   * - ``ayb_cov``
     - ``adapt_sinr1`` seed 1
     - ``ayb_cov_chk``, ``ayb_cov_mirror_chk``
   * - ``ayb_solver``
     - ``adapt_sinr1`` seed 1
     - ``ayb_solver_chk``, ``ayb_solver_sched_chk``, ``ayb_solver_lane_chk``,
       ``ayb_solver_seq_chk``, ``ayb_solver_colbuf_chk``,
       ``ayb_cfg_store_mirror_chk``
   * - ``ayb_combiner``
     - ``random_config`` seed 1
     - ``ayb_combiner_chk``

The adaptive test of the covariance estimator and the solver is checked by
``dv/model/check_adaptive.py``, so the solved weights and the output SINR are
compared as in the RTL run.
