Ayacucho-ABF verification plan
==============================

We verify the block at its ports against the *Ayacucho-ABF interface
specification*. The top-level testbench drives stimulus only and writes every
port transaction to a log. One transaction-level reference model replays that
log and predicts every output beat and every APB response, and SciPy's Cholesky
solve checks the solved weights independently. Bound SystemVerilog checkers
watch the port and unit rules while the simulation runs. The model and the
top-level tests were written from the specification without reading the RTL.
Where the two disagree, the specification decides which one is fixed.

A test never carries an expected value of its own. A new test needs no change
to the model as long as it stays within the modelled behaviour.

Testbench
---------

The testbench (``dv/tb``) instantiates ``ayb_top`` with behavioural models of
everything around it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - model
     - behaviour
   * - array plant
     - plane waves from directions on the 4x4 grid, each a sum of tones spread
       over the band. Every tone reaches every element with the exact phase of
       its true delay, so the delay holds across the whole band. Complex
       Gaussian noise is added, and an interferer above the 16-bit range drives
       the front end to full scale.
   * - front-end lanes
     - per-element gain and phase error, integer skew, rounding and saturation
       to 16 bits. Gaps (no valid) and partial beats (some valids) come at set
       rates, with random payload on every lane that is not valid.
   * - random source
     - full-range or reduced-range uniform samples, used where bit-exactness
       matters more than realism
   * - APB4 host
     - setup and access phases, any PSTRB and PPROT, unbounded wait states,
       PRDATA and PSLVERR captured. A read drives a new random PWDATA in every
       cycle of its transfer. An access is abandoned when reset is asserted.
   * - watchdog
     - fails a run after ``+MAX_CYCLES`` clocks (400,000 by default) or after
       an access without PREADY for 1,000 cycles

Inputs change just after the rising edge and every port is logged at the falling
edge, so a logged value is the one that the block samples. Cycle c in the log is
the clock period that ends at the edge where the block samples the value.

The build uses ``--x-assign unique --x-initial unique`` and every run uses
``+verilator+rand+reset+2`` with a fixed seed, so the block starts from random
state. Stimulus comes from the testbench's own generator seeded by ``+SEED``,
so a seed gives the same stimulus on any simulator.

The test files are included in the body of the class ``ayb_tb_tests``, which
extends the host class ``ayb_tb_host`` inside module ``ayb_tb``. Every test is a
task of that class and reads and drives the module's signals directly. A test
uses the helpers of the testbench (``wr``, ``rd``, ``arm``, ``load_shadow``,
``wait_index`` and the stream controls) and checks only its own progress, such
as a poll that must end. Anything it measures goes to the log with
``measure``. An ``always`` block, or a variable that one reads, is declared in
``ayb_tb.sv``.

RAM models
~~~~~~~~~~

Every testbench that holds a RAM compiles the behavioural models of the RAM
wrappers. They change the word that a unit sees if it uses read data later
than the rule of *Ayacucho-ABF design notes*, section RAMs, allows:

* The one-port model loads its read data in every cycle with ``ce`` high, in a
  write cycle with the addressed word from before the write, and makes it
  unknown in a cycle with ``ce`` low.
* The 1R1W model makes its read data unknown in a cycle with ``re`` low. A read
  of the word written in the same cycle returns the old word.

Under ``--x-assign unique`` Verilator gives the unknown word of each model
instance a pattern that is fixed at start-up, random under
``+verilator+rand+reset+2`` and zero without it. The top-level tests,
``test-cov`` and the corner run of ``test-solver`` therefore see a random word,
and the first run of ``test-solver`` sees zero.

``make test-top TB_MACROS=1 BUILD=<folder>`` builds the testbench with
``AYB_ASAP7_MACROS`` and the macro models of ``dv/gate``, so the wrappers' macro
branches are simulated. The two one-port macro models instantiate the one-port
model, and the register-file macro model reads in the same way as the 1R1W
model. The gate-level tests use the same macro models for the macros of a
netlist.

We checked that the models catch a late use. With the covariance MAC adding the
stored high halves straight from the RAM output in p4, one cycle after the port
took a write-back, ``test-cov`` fails 683 of its 1,452 checks and
``adapt_sinr1`` seed 1 fails. There SOLVE_STATUS reads 0x00113D09 instead of zero,
and 1,702 output samples of each beam differ from the solved banks.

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
   * - ``H``
     - cycle, beams whose engine hold the testbench forces high (decimal, bit b
       for beam b)
     - every cycle of a forced hold (``adapt_hold_sweep``)
   * - ``M``
     - free text
     - a figure measured by the testbench
   * - ``X``
     - free text
     - a testbench error, which fails the run
   * - ``E``
     - cycle
     - once, when the run ends normally

Reference model
---------------

The reference model is the Python package ``dv/model/ayb_model``. Two checkers
drive it from a port log. The streaming model (``check_stream.py``) covers the
sample path, the weight banks and the registers, and the adaptive checker
(``check_adaptive.py``) adds the covariance estimator, the weight solver and
everything that the engine changes.

Streaming model
~~~~~~~~~~~~~~~

``stream.py`` replays a log cycle by cycle. It predicts, bit for bit:

* calibration, alignment, per-beam TTD, the combiner sum and the final shift
  with convergent rounding and saturation, for both lanes of both beams
* the sample counter, counter presets, manual arms with the modular compare,
  late swaps, and the bank of every sample, swaps at odd indices included
* where every shadow write lands, and the refusals of *Ownership of the shadow*
* an output for every valid beat of an enabled beam exactly 18 cycles later,
  none for a beat whose output would come after a reset, and none without a
  beat
* the cycle in which every access is taken, and so its wait states
* PSLVERR and read data of every register, the sticky status bits, the ELEM_SAT
  register and ``irq`` in the completing cycle of each access

The model works to these conventions:

* A cycle is in reset when ``rst_n`` was low in it or in one of the two cycles
  before.
* An access acts in the cycle t in which the block takes it. That is one cycle
  before it completes, or two for a read of the weight bank or the configuration
  store.
* Within a cycle the access is applied first and then the lane beat, so a
  setting written in cycle t acts on the beat of cycle t.
* An access taken in a reset cycle is an error. An access held through a reset
  has its first access cycle in the first cycle out of reset.
* The port opens in the second cycle out of reset (*Clock and reset*), so both
  models hold an access whose first access cycle is the first one out of reset
  to the rules of *APB access* from the second.

Every read is held to the cycle that the specification gives: status bits from
the table in *Interrupts*, bank roles, ARMED and SHADOW_BUSY from *Ownership of
the shadow*, COMMIT_BUSY and the commit copy from *Beam configuration*, and
wait states from *APB access*. The model leaves some engine outcomes open once
the engine has been started, as *Known issues* lists. An adaptive beam's output
is therefore checked by the adaptive checker, or the beam is kept disabled.

Adaptive checker
~~~~~~~~~~~~~~~~

The adaptive checker checks the logs of the ``adapt_*`` tests. It reads the
same records as the streaming model and uses its ingest and lane table. For
every window it rebuilds the covariance from the logged lane data as exact
integer sums (``cov.py``), solves it with the bit-accurate solver model
(``solver.py`` and ``fparith.py``, written from *Weight solver* and *Weight
solver arithmetic*) and, independently, with SciPy's double-precision Cholesky
solve (``lcmv.py``). It checks:

* live weights, scale and TTD read back over APB, and the shadow while the host
  owns it, bit-exact against the solver model
* the beat of every swap, on time or late, with no tolerance, and the
  ``tuser`` bank bit of every output sample
* every output sample of both beams against the banks that the expected swaps
  make live
* the output SINR on the steered taps within 0.5 dB of the double-precision
  LCMV solution on the same snapshots and loading
* each constraint within the tolerance of *Solve and result*
  (``|c_j^H w - f_j| <= 2^(E - 8)``)
* SOLVE_CYCLES equal to the value of *Solve and result* for the beams taking
  part, and so the adaptation time of at most 14,400 clocks
* the shadow write schedule, the shadow words left by a clear of ADAPTIVE or an
  abort, and the beams reported in SOLVE_STATUS
* the write phase behind a forced engine hold, from the ``H`` records (see
  ``adapt_hold_sweep``)
* SOLVE_STATUS, WIN_END, ENGINE_STATUS, BEAM_STATUS (LIVE, HOST_OWNS, AUTO,
  SHADOW_BUSY, COMMIT_BUSY) and every INT_STATUS and ELEM_SAT bit, each in every
  read, at the cycles of the specification
* the refusal of commits and pending writes while COMMIT_BUSY is set, the next
  window start after a WIN_INTERVAL write, and the wait states of every CFG_C
  and CFG_QW access

A test built to fault at a chosen pivot or beam cause also fails if the model no
longer gives that fault, so the stimulus cannot drift into a clean solve
unnoticed.

Scenarios (array, interferers, constraints, loading) come from
``dv/model/ayb_model/scenario.py``, which writes stimulus and configuration
files into ``$(BUILD)/tb/adaptive/seed<N>`` before the runs. Seed 1 is each case
as written. A later seed keeps the beams, powers and loading, draws new noise
and tone phases, and moves every interferer by up to 3 degrees in theta and 6
degrees in phi. The checker rebuilds the scenario of the seed in the log.

``make test-model-adaptive`` checks the model pieces against exact rational
arithmetic, ``numpy.einsum`` and SciPy, the NumPy array operators of the solver
model against the scalar ones bit for bit, and the checker's cycle rules on
cases worked by hand from the specification. The checkers and the self-test run
BLAS on one thread, because idle OpenBLAS threads spin on a loaded machine.

Bound checkers
--------------

Every checker is bound in every top-level build, with assertions on. The
covariance and solver unit testbenches also carry ``ayb_cov_chk`` and the solver
checkers. The mirror checkers are the concurrent forms of the formal properties
(see *Formal verification*).

.. list-table::
   :header-rows: 1
   :widths: 30 18 52

   * - checker
     - bound to
     - rules
   * - ``ayb_port_chk``
     - ``ayb_top``
     - port rules, listed below
   * - ``ayb_reset_mirror_chk``
     - ``ayb_top``
     - PREADY and the first access after the release of reset
   * - ``ayb_regs_chk``, ``ayb_regs_mirror_chk``
     - ``ayb_regs``
     - APB handshake, refusals, one effect per write, the port closed in reset
       and in the first cycles out of it, the requests to the weight bank and
       the configuration store
   * - ``ayb_wbank_chk``, ``ayb_wbank_mirror_chk``
     - ``ayb_wbank``
     - sample counter, swaps as scheduled, the live bank never written, shadow
       ownership, ``tuser`` bank bits
   * - ``ayb_cfg_store_mirror_chk``
     - ``ayb_cfg_store``
     - pending and committed sets stable, commit copies, no read during the
       clear or a copy
   * - ``ayb_cov_chk``, ``ayb_cov_mirror_chk``
     - ``ayb_cov``
     - window starts and ends, hand-over to the solver, read and write-back
       slots
   * - ``ayb_ingest_chk``, ``ayb_ingest_align_chk``, ``ayb_presteer_chk``,
       ``ayb_combiner_chk``
     - the units of the same names
     - valid and tag latency, saturation and overflow flags on valid beats,
       zero framing, the alignment pointer stepping on valid beats
   * - ``ayb_solver_chk``
     - ``ayb_solver``
     - one bank and right-hand-side writer per cycle, no read of the word being
       written, no write to a held beam, reads only while the window is ready,
       writes stopped by an abort
   * - ``ayb_solver_sched_chk``, ``ayb_solver_seq_chk``,
       ``ayb_solver_lane_chk``, ``ayb_solver_colbuf_chk``
     - the solver, its sequencers, lanes and column buffers
     - the lane schedule (see *Column buffer schedule checks*)

The port checker sees only the ports.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - property
     - rule
   * - ``a_latency``
     - each ``tvalid`` equals the valid-beat pattern 18 cycles earlier, masked
       by the beam enable that the APB port wrote (from the cycle in which the
       write was taken), and is low for beats that a reset cut off
   * - ``a_zero_idle``
     - ``tdata`` and ``tuser`` are zero while ``tvalid`` is low
   * - ``a_bank_change``
     - for a beam that has not been made adaptive, every change of the
       ``tuser`` bank bit between two output samples needs an accepted arm of
       its own, taken at least 18 cycles earlier. Swaps on the valid beats of
       a disabled beam are not seen, so each change shown uses up one arm and
       at most one arm is carried past an output beat, because only one can
       be pending. The bit changes at most once per beat, or twice (before
       lane 0 and at lane 1) in the first beat after such hidden beats
   * - ``a_reset_quiet``
     - PREADY, ``irq`` and both ``tvalid`` are low while the block is in reset,
       including the cycle between the two release edges
   * - ``a_no_ready_first_cycle``
     - PREADY is low in the first access cycle
   * - ``a_port_opens_late``
     - PREADY is low in the first two cycles out of reset
   * - ``a_response_quiet``
     - PSLVERR and PRDATA are zero in every cycle without PREADY
   * - ``a_wait_bound``
     - no access has more than 511 wait states (a CFG_C read behind the clear
       and a commit copy)
   * - ``a_setup_access``, ``a_enable_select``, ``a_stable_wait``,
       ``a_enable_drop``, ``a_read_strobe``
     - the APB4 host rules, which check the host model

Running and judging tests
-------------------------

``make test`` runs side by side the unit testbenches (``test-cov``,
``test-fp``, ``test-solver``), the register header check (``header-check``), the
model self-test (``test-model-adaptive``) and the top-level tests
(``test-top``).

``make test-top`` builds the testbench once and hands every ``name:seed`` entry
of ``TB_TESTS`` (``dv/tb/tests.mk``) to ``dv/tb/run_tests.py``. The runner
simulates in parallel, the streaming runs before the adaptive ones and the
longest of each kind first, by the seconds that the last run in the build folder
recorded, or else by ``dv/tb/run_seconds.txt``. A run in neither is started
first. The runner checks each ``adapt_*`` log with the adaptive checker as soon
as its simulation ends, and checks the other logs together with the streaming
model, which counts the cover points over the whole set. A run fails when the
simulation ends with an error (an assertion, the watchdog, a testbench ``X``
record), when its log has no end record, or when its model finds a mismatch or
compares nothing. The target fails if any run fails. Each run prints ``N passed,
N failed``, the figures it measured and the range of wait states of every access
class. A mismatch prints a short case with the beat, its positions and index,
the bank tags and the expected and seen values. Misses are printed as a list.

One run by hand::

    build/tb/obj/ayb_tb +TEST=swap_manual +SEED=2 +LOG=build/tb/swap_manual_2.log \
        +verilator+rand+reset+2 +verilator+seed+2
    python3 dv/model/check_stream.py -v build/tb/swap_manual_2.log

A check that fails on an issue in *Known issues* is reported, not failed. The
adaptive checker holds the names of such issues in ``KNOWN_ISSUES``, and a
failing check under one of them prints ``KNOWN`` with the issue's name and does
not fail the run. The list is empty in this revision, so every check counts.
The streaming model has no such list.

``make test-soak``, outside CI, runs every test of ``TB_TESTS`` except
``round_floor`` (whose patterns are fixed) on ``SOAK_SEEDS`` seeds from
``SOAK_FIRST`` (20 from 1 by default), and ``SOAK_TESTS`` narrows the list. Each
log is checked alone and deleted when it passes, so the cover points are not
counted over the set.

A new test is a task in a test file, a line in ``run_test`` (or in the dispatch
task of its file) and one entry per seed in ``TB_TESTS``.

Test plan
---------

Targets and invariants
~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 24 26 22 28

   * - requirement
     - rule
     - tests
     - checked by
   * - constant latency of at most 24 clocks
     - 18 clocks, lane ports to beam ports (*Latency*)
     - every top-level test
     - ``a_latency`` and both models, on every output beat
   * - combiner bit-exact to the model
     - every output sample equal
     - every top-level test
     - streaming model, and the adaptive checker from the live banks
   * - no output sample mixes old and new weights
     - each beat is formed by one bank, named by its ``tuser`` bank bit, and a
       swap takes effect at the sample that *Manual swaps* or *Automatic swaps*
       gives
     - ``swap_manual``, ``shift_release``, ``shadow_hold_two``, ``meet_arm``,
       ``meet_preset``, ``adapt_clear_swap``, ``adapt_gap_clear``,
       ``adapt_gap_late`` and every adaptive test
     - both models (bank of every sample and the output of that bank),
       ``a_bank_change``, the weight bank checkers and proofs
   * - constraints met
     - ``|c_j^H w - f_j| <= 2^(E - 8)`` (*Solve and result*), and a beam that
       misses it falls back with cause 5
     - every solved beam, ``adapt_dependent``, ``adapt_low_power``
     - adaptive checker, solver unit test
   * - output SINR
     - within 0.5 dB of the double-precision LCMV solution on the same
       snapshots and loading
     - every solved beam, up to three interferers at 30 dB INR
       (``adapt_sinr1`` to ``adapt_sinr3``)
     - adaptive checker (SciPy Cholesky solve)
   * - adaptation time of at most 14,400 clocks
     - SOLVE_CYCLES equal to the specified value of the beams taking part
     - ``adapt_time`` and every solve
     - adaptive checker, ``int_engine``, solver unit test
   * - solved weights
     - bit-exact to the solver model
     - every solve
     - adaptive checker, solver unit test
   * - covariance sums
     - exact 48-bit sums
     - every window
     - covariance unit test, and the adaptive checker through the solved
       weights

Corner cases
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 40 34

   * - corner case
     - tests
     - checks
   * - swap request on the last snapshot of a window
     - ``adapt_swap_last``, ``adapt_meet_end``
     - swap beat, bank of every sample, the adapting beam unaffected
   * - dead element, rank-deficient covariance
     - ``adapt_dead``, ``adapt_dead_first``, ``adapt_dead_last``,
       ``adapt_fallback_qw``, ``adapt_pivot_last``, solver unit corner set
     - shared fault with the pivot index and quiescent fallback at zero
       loading, a clean solve with loading
   * - full-scale interferer driving saturation
     - ``saturation``, ``adapt_full``, ``round_floor``, ``adapt_range_fault``,
       ``int_edges``
     - saturated samples bit for bit, ELEM_SAT and BEAMb_OVERFLOW at their cycles
   * - reset in the middle of a solve
     - ``adapt_reset``, ``reset_solve``, ``reset_solve_both``,
       ``reset_solve_beam1``, ``reset_first``, solver and covariance unit tests
     - reset values, no write or swap from the cut solve, an access in the
       first cycle out of reset, a clean restart
   * - one beam reconfigured while the other streams
     - ``beam_reconfig``, ``adapt_reconfig``, ``adapt_meet_write``,
       ``adapt_meet_take``, ``adapt_clear_alone``, ``adapt_clear_both``
     - the other beam's output and swaps unchanged
   * - reset alone, in mid-traffic, and an access in the first cycle after it
     - ``reset_alone``, ``reset_traffic``, ``reset_first``, ``meet_reset_hold``
     - ``a_reset_quiet``, ``a_port_opens_late``, completion cycle of the first
       access, reset values

Features
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - feature (specification section)
     - tests
   * - element ingest, calibration and alignment 0 to 63 (*Element ingest*)
     - ``random_config``, ``delay_max``, ``gaps_mismatch``, ``saturation``,
       ``round_floor``
   * - pre-steering TTD 0 to 15 (*Pre-steering*)
     - ``random_config``, ``delay_max``
   * - combiner, final shift, rounding and saturation (*Combiner and output*)
     - ``random_config``, ``round_floor``, ``saturation``, ``shift_release``,
       ``adapt_range_fault``
   * - manual swaps and the sample counter (*Manual swaps*)
     - ``swap_manual``, ``counter_wrap``, ``meet_arm``, ``meet_preset``,
       ``shift_release``, ``shadow_hold_two``, ``scale_strobe``
   * - automatic swaps (*Automatic swaps*)
     - every adaptive test, ``adapt_preset``, ``adapt_clear_swap``,
       ``adapt_gap_clear``, ``adapt_gap_late``
   * - shadow ownership and ADAPTIVE (*Ownership of the shadow*)
     - ``adaptive_rules``, ``adapt_arm_cancel``, ``adapt_meet_take``,
       ``adapt_meet_write``, ``adapt_meet_last``, ``adapt_clear_alone``,
       ``adapt_clear_both``, ``adapt_clear_swap``, ``adapt_meet_meta``
   * - windows, engine control and WIN_INTERVAL (*Windows and snapshots*)
     - ``int_engine``, ``adapt_meet_engine``, ``adapt_meet_control``,
       ``adapt_interval_behind``, ``adapt_abort_restart``, ``adapt_gap_mismatch``
   * - beam configuration and commits (*Beam configuration*)
     - ``adapt_kseq``, ``adapt_ttd_refuse``, ``adapt_commit_window``,
       ``adapt_commit_rules``, ``adapt_partial_update``, ``adapt_meet_commit``,
       ``adapt_meet_point``, ``adapt_meet_point_both``, ``adapt_meet_solve_end``,
       ``adapt_meet_solve_end_beam1``, ``adapt_commit_bound``,
       ``adapt_commit_gap``, ``adapt_commit_point``, ``adapt_abort_commit``,
       ``regs_refuse``
   * - solve, status and beams reported (*Solve and result*)
     - ``adapt_time``, ``adapt_status_change``, ``adapt_leave_fault``,
       ``adapt_meet_done``, ``adapt_meet_done_beam1``, ``adapt_meet_done_both``,
       ``adapt_meet_meta``, ``adapt_hold_sweep``
   * - faults and fallback (*Faults and fallback*)
     - ``adapt_dead``, ``adapt_dead_first``, ``adapt_dead_last``,
       ``adapt_fallback_qw``, ``adapt_beam1_fault``, ``adapt_range_fault``,
       ``adapt_pivot_last``, ``adapt_dependent``, ``adapt_low_power``, solver
       unit corner set
   * - abort (*Abort*)
     - ``adapt_abort``, ``abort_engine``, ``adapt_meet_abort_both``,
       ``adapt_meet_done``, ``adapt_abort_restart``, ``adapt_meet_meta``,
       ``adapt_abort_commit``
   * - APB access and the register map (*APB access*, *Registers*)
     - ``regs_basic``, ``regs_map``, ``regs_strobe``, ``regs_strobe_qw``,
       ``regs_strobe_c``, ``regs_refuse``, ``regs_live``, ``scale_strobe``,
       ``adapt_interval_behind``
   * - interrupts and status bits (*Interrupts*)
     - ``int_sources``, ``int_engine``, ``int_edges``, ``adapt_status_edges``,
       ``adapt_full``, ``adapt_gap_mismatch``, ``adapt_range_fault``
   * - lane gaps, partial beats and LANE_MISMATCH (*Sample stream*)
     - ``gaps_mismatch``, ``adapt_gap_mismatch``, ``int_edges``
   * - requests that meet (*Requests that meet*)
     - the ``meet_*`` and ``adapt_meet_*`` tests, ``adapt_clear_*``,
       ``adapt_gap_*``, ``adapt_commit_*``

A meeting test places each access in the cycle before the one in which the block
must take it. The testbench computes that cycle from the start beat of the
window and the specified SOLVE_CYCLES, because the streams of these tests have
no gaps unless the test makes one.

Streaming tests
~~~~~~~~~~~~~~~

These tests are checked by the streaming model.

.. list-table::
   :header-rows: 1
   :widths: 22 8 70

   * - test
     - seeds
     - purpose
   * - ``regs_basic``
     - 1, 2
     - reset values, PSLVERR, PPROT, PSTRB, field range limits and read-back of
       the main registers
   * - ``random_config``
     - 1 to 4
     - random calibration, alignment, TTD, weights and shifts on both beams,
       changed while streaming with random gaps
   * - ``delay_max``
     - 1, 2
     - alignment 63 and TTD 15 from the first beat after reset, then every
       alignment changed while streaming
   * - ``swap_manual``
     - 1, 2
     - swaps at even and odd indices, late arms, re-arms, an arm in the cycle
       the swap is decided and a preset skipping an armed index
   * - ``beam_reconfig``
     - 1, 2
     - beam 1 disabled, reloaded, armed and enabled six times while beam 0
       streams plant data
   * - ``saturation``
     - 1, 2
     - full-scale interferer with calibration gain near 1.9 and a small final
       shift, ELEM_SAT, INT_STATUS and ``irq`` and their clears
   * - ``gaps_mismatch``
     - 1, 2
     - front-end errors and skew compensated by alignment, gaps, partial beats
       and LANE_MISMATCH
   * - ``reset_traffic``
     - 1, 2
     - three resets in mid-traffic inside APB access phases, with a read and a
       beat in the first cycle out of reset
   * - ``shift_release``
     - 1, 2
     - SHADOW_SCALE completing 1 to 4 cycles after the swap beat at even and odd
       indices, with large changes of the final shift
   * - ``counter_wrap``
     - 1, 2
     - counter preset near 2^48, swaps on both sides of the wrap, COUNTER_LO and
       COUNTER_HI read-back
   * - ``adaptive_rules``
     - 1, 2
     - ADAPTIVE cancelling an arm, shadow writes and arms refused, ownership
       returned, commits refused with unequal TTD
   * - ``round_floor``
     - 1
     - rounding ties at the edge of the 16-bit range in the final shift, the
       adder tree and calibration, and values just outside that saturate
   * - ``scale_strobe``
     - 1, 2
     - byte-wise writes of SHADOW_SCALE, SHADOW_TTD and SHADOW_W, swapped live
       and read back through the live registers
   * - ``regs_map``
     - 1, 2
     - reset value of every register and window word, every unmapped word, and
       all 16 PSTRB patterns on every read-only register
   * - ``regs_strobe``
     - 1, 2
     - all 16 PSTRB patterns, each followed by a read, on every writable
       register and the command registers
   * - ``regs_strobe_qw``
     - 1, 2
     - all 16 PSTRB patterns on every CFG_QW word of both beams, the first ones
       inside the clear after reset
   * - ``regs_strobe_c``
     - 1, 2
     - the same on every CFG_C word of both beams
   * - ``regs_refuse``
     - 1, 2
     - every PSLVERR rule: unprivileged writes, range limits after byte
       merging, adaptive beams, unequal TTD, writes while COMMIT_BUSY
   * - ``regs_live``
     - 1, 2
     - wait states of every access class, idle and during a commit copy, and
       the live bank read back after manual swaps
   * - ``int_sources``
     - 1, 2
     - every interrupt source that needs no engine, set alone, gated by
       INT_ENABLE and cleared, also while its events keep coming
   * - ``int_engine``
     - 1, 2
     - the engine interrupts and SOLVE_STATUS causes from SINGLE windows, and
       the exact deferred start beat behind a read-out, checked in the
       testbench
   * - ``int_edges``
     - 1
     - every status bit, bank role, SHADOW_BUSY and COMMIT_BUSY read one cycle
       before and in the first cycle of its change
   * - ``reset_alone``
     - 1, 2
     - a quiet reset and three in mid-traffic with an access in flight, each
       followed by a write in the first cycle out of reset
   * - ``reset_first``
     - 1, 2
     - quiet, mid-traffic and mid-solve resets, each followed by an access in
       the first, second or third cycle out of reset
   * - ``reset_solve``
     - 1, 2
     - reset 2,500 cycles into a solve inside a shadow write, reset values,
       then a window and solve that end normally
   * - ``reset_solve_both``
     - 1, 2
     - as ``reset_solve`` with both beams adaptive, then a restart in which
       both solve and swap on time
   * - ``reset_solve_beam1``
     - 1, 2
     - as ``reset_solve`` with beam 1 adaptive alone while beam 0 streams under
       the model
   * - ``shadow_hold_two``
     - 1, 2
     - a second swap armed as the first is decided, with a SHADOW_SCALE write
       held across both swaps
   * - ``abort_engine``
     - 1, 2
     - ABORT in mid-window and in mid-solve with a commit waiting, then a
       SINGLE window that ends normally
   * - ``meet_arm``
     - 1, 2
     - arms taken in the cycles around the beat that carries the armed index,
       and with no beat in that cycle
   * - ``meet_preset``
     - 1, 2
     - counter presets taken in the cycle whose beat carries an armed index,
       onto it, past it and back from it
   * - ``meet_reset_hold``
     - 1
     - five accesses held through reset assertion and release, with beats on
       the lanes throughout

In ``int_engine``, ``abort_engine`` and the ``reset_solve`` tests the testbench
checks the engine outcomes that the streaming model leaves open, each against a
bound of the specification:

* a status bit is set within 24 cycles of its event
* the engine is idle (ENGINE_STATUS[3:0] zero) 8 cycles after an abort, and
  ABORT_DONE is set 24 cycles later
* WIN_END is the counter index of the beat carrying the 256th snapshot
* SOLVE_DONE comes within 14,400 clocks of the window end, and SOLVE_CYCLES
  equals the specified value for beam 0 alone and for no beam
* an idle commit ends within 260 cycles, and one that waited ends after an
  abort or at the next window start at the latest
* the deferred start beat behind a read-out is in c + 403, with c the
  window-end beat

A failed expectation is a testbench error. Each run prints the number of
expectations that held.

Adaptive tests
~~~~~~~~~~~~~~

These tests are checked by the adaptive checker. Scenarios ``adapt_i1`` to
``adapt_i3`` hold one to three interferers at 30 dB INR over the full band.

.. list-table::
   :header-rows: 1
   :widths: 26 8 66

   * - test
     - seeds
     - purpose
   * - ``adapt_sinr1``
     - 1, 2
     - one interferer, a common TTD per beam that differs between beams, swap
       at window end plus 28,800 samples
   * - ``adapt_sinr2``
     - 1, 2
     - the same with two interferers
   * - ``adapt_sinr3``
     - 1, 2
     - the same with three interferers and two windows at interval 270
   * - ``adapt_time``
     - 1, 2
     - K = 4 on both beams with swap offset 0, for the adaptation time and
       SOLVE_CYCLES
   * - ``adapt_kseq``
     - 1, 2
     - K sequences with stale constraint columns, swap targets on and one beat
       before each beam's last shadow write
   * - ``adapt_fallback_qw``
     - 1, 2
     - shared fault while pending quiescent writes run, live weights equal to
       the committed quiescent set
   * - ``adapt_dead``
     - 1, 2
     - dead element: fallback with the pivot index at zero loading, a clean
       solve with loading
   * - ``adapt_dead_first``
     - 1, 2
     - as ``adapt_dead`` with element 0 dead, zero pivot at index 0
   * - ``adapt_dead_last``
     - 1, 2
     - as ``adapt_dead`` with element 15 dead, zero pivot at index 60
   * - ``adapt_beam1_fault``
     - 1, 2
     - a zero constraint column gives beam 1 a Gram fault while beam 0 solves
       the same window
   * - ``adapt_full``
     - 1, 2
     - full-scale interferer during the window, then ELEM_SAT read at its set
       cycle
   * - ``adapt_swap_last``
     - 1, 2
     - manual swap on the window's last snapshot and on the odd index after it
       while the other beam adapts
   * - ``adapt_reset``
     - 1, 2
     - reset in mid-solve, an access in the first cycle after it, then a first
       solve after reset
   * - ``adapt_abort``
     - 1, 2
     - abort in mid-solve and during the bank write, live banks untouched, next
       solve bit-exact
   * - ``adapt_reconfig``
     - 1, 2
     - one beam committed, re-steered, made adaptive, cleared in mid-solve and
       swapped by hand while the other adapts
   * - ``adapt_ttd_refuse``
     - 1, 2
     - commits with unequal TTD refused and the committed set kept
   * - ``adapt_commit_window``
     - 1, 2
     - commits on both sides of a configuration point, no solve mixing two
       configurations
   * - ``adapt_commit_rules``
     - 1, 2
     - pending writes and a second commit refused while COMMIT_BUSY
   * - ``adapt_preset``
     - 1, 2
     - counter preset half its range away during a solve, automatic swap on
       time
   * - ``adapt_arm_cancel``
     - 1, 2
     - ADAPTIVE set with an arm pending and half a shadow written, no swap at
       the armed index
   * - ``adapt_partial_update``
     - 1, 2
     - partial update after a commit keeps the other committed fields
   * - ``adapt_meet_end``
     - 1
     - SWAP_OFFSET, ADAPTIVE and LOADING written in the cycles after a
       window-end beat
   * - ``adapt_meet_last``
     - 1
     - ADAPTIVE cleared and ABORT taken around beam 0's last shadow write
   * - ``adapt_meet_write``
     - 1
     - the host rewrites a shadow that it took back while the engine would
       still write it, and a preset at an automatic swap beat
   * - ``adapt_meet_commit``
     - 1
     - commits three cycles before and three cycles after a window start
   * - ``adapt_meet_engine``
     - 1
     - SINGLE with ABORT, and SINGLE written again during a window and its solve
   * - ``adapt_meet_take``
     - 1
     - ADAPTIVE around an armed swap beat, and ADAPTIVE, SWAP_OFFSET and
       LOADING around their last cycles after a window end
   * - ``adapt_meet_done``
     - 1
     - SINGLE and ABORT around beam 0's last shadow write
   * - ``adapt_meet_done_beam1``
     - 1
     - the same with beam 1 solving alone
   * - ``adapt_meet_point``
     - 1
     - commits after a solve end and around a start beat at interval 478
   * - ``adapt_meet_solve_end``
     - 1
     - commits around a solve end that is the next configuration point
   * - ``adapt_meet_solve_end_beam1``
     - 1
     - the same with beam 1 solving alone
   * - ``adapt_clear_alone``
     - 1, 2
     - ADAPTIVE cleared one cycle before, in and after a beam's own last shadow
       write, each beam solving alone
   * - ``adapt_clear_both``
     - 1, 2
     - the same with both beams taking part
   * - ``adapt_clear_swap``
     - 1, 2
     - ADAPTIVE cleared one cycle before, in and after the beat of an automatic
       swap sample
   * - ``adapt_meet_done_both``
     - 1
     - SINGLE and commits around beam 0's last write and the end of a solve of
       both beams
   * - ``adapt_meet_abort_both``
     - 1
     - ABORT at five points around the end of a solve of both beams, and the
       shadow words each leaves
   * - ``adapt_meet_point_both``
     - 1
     - commits at the end of a solve of both beams as a configuration point
   * - ``adapt_meet_meta``
     - 1
     - both beams with swap offset 0, one request per solve: ADAPTIVE of beam 0
       cleared around its scale write, of beam 1 before its slot, at its first
       and last two weights and around its scale write, and ABORT around beam
       1's scale write. SINGLE at the end of each solve, all four banks read
       back
   * - ``adapt_pivot_last``
     - 1
     - directed lane data that faults first at pivot 63
   * - ``adapt_leave_fault``
     - 1
     - a faulted beam 1 leaving one cycle before the status is taken
   * - ``adapt_gap_clear``
     - 1
     - ADAPTIVE cleared in and around a lane gap across an on-time swap beat
   * - ``adapt_gap_late``
     - 1
     - the same for a late swap whose last shadow write lies in the gap
   * - ``adapt_gap_mismatch``
     - 1
     - gaps and partial beats throughout, a swap offset that counts valid
       samples, LANE_MISMATCH at its set cycle
   * - ``adapt_meet_control``
     - 1
     - RUN and SINGLE rewritten while RUN is set, WIN_INTERVAL changed, and
       ENGINE_CTRL = 0 during a single window
   * - ``adapt_range_fault``
     - 1
     - beam 0 normalization fault (cause 4) through a committed shift, and
       output overflow at its set cycle
   * - ``adapt_abort_restart``
     - 1
     - RUN and SINGLE restarting at once after an abort in the read-out, and
       ENGINE_STATUS after it
   * - ``adapt_commit_bound``
     - 1
     - COMMIT_BUSY read back to back around its bound after a commit that
       waited for a solve
   * - ``adapt_commit_gap``
     - 1
     - a commit while a SINGLE waits for its start beat behind a lane gap
   * - ``adapt_commit_point``
     - 1
     - a commit taken at a start beat as configuration point, with and without
       an abort before its copy
   * - ``adapt_abort_commit``
     - 1, 2
     - ABORT written with RUN kept set: a commit waiting for a solve at the
       abort (three rounds), commits taken 3, 4, 5, 6 and 40 cycles after an
       abort in a window and 4,000 and 17,280 cycles after the last one, each
       with COMMIT_BUSY read back to back where it clears, then RUN set again
       from 0 with a commit waiting for the configuration point, and last RUN
       and ABORT written together with RUN low
   * - ``adapt_status_edges``
     - 1
     - engine status bits, AUTO, LIVE, LIVE_W and COMMIT_BUSY read one cycle
       before and in the first cycle of each change
   * - ``adapt_status_change``
     - 1
     - SOLVE_STATUS read at each of three changes
   * - ``adapt_interval_behind``
     - 1
     - WIN_INTERVAL writes behind the count, constraint RAM reads during copies,
       WIN_END and ENGINE_STATUS at their edges
   * - ``adapt_dependent``
     - 1, 2
     - beam 0 alone from reset with two equal constraint columns and two
       different responses, random lane data in -1500..1500, fallback to a
       random quiescent set read back from the live bank
   * - ``adapt_low_power``
     - 1, 2
     - beam 0 alone from reset with random K, C and f, LOADING 1 and a window
       whose only non-zero sample is (20, 0) on element 6 at snapshot 100
   * - ``adapt_hold_sweep``
     - 1
     - the engine hold forced for 1, 2 or 7 cycles at one point of the write
       phase in each of 12 solves of both beams, with reads at the moved end
       of the solve

No port sequence can raise the weight bank's hold on the engine's writes while
a beam that takes part is written, because such a beam is swapped only before
its window-end beat or after its own last write. ``adapt_hold_sweep`` therefore
forces the hold net between the weight bank and the solver from the testbench.
A hold of beam b in a cycle with a write of beam b on the port keeps the whole
write phase back by one cycle (*Weight solver*, section Schedule), and the
checker moves the later writes, the solve end, SOLVE_CYCLES, the status cycles
and the automatic swap with it. A
held write phase cut by an abort or a clear of ADAPTIVE is not modelled and
fails the check.

``adapt_pivot_last`` needs directed data because the plant model's only exact
rank loss, a dead element, faults at the element's first index. Index 63 is
element 15 at tap 3. The scenario stimulus of ``adapt_i1`` repeats every 32,768
beats, so zeroing lane 1 of element 15 in every 64th stimulus beat, with the
SINGLE write placed so that every snapshot lies three positions after such a
zero, makes row 63 exactly zero.

Cover points
~~~~~~~~~~~~

The streaming model counts 32 cover points over the streaming runs of
``make test-top``. ``check_stream.py`` lists any that no run hit, and ``make
coverage`` fails on one.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - group
     - cover points
   * - swaps
     - ``swap_even``, ``swap_odd``, ``swap_late``, ``swap_disabled_beam``,
       ``rearm_pending``, ``arm_in_swap_cycle``, ``preset_while_armed``,
       ``counter_wrap``
   * - settings and data
     - ``align_63``, ``ttd_15``, ``shift_below_0``, ``shift_above_47``,
       ``ingest_sat``, ``output_sat``, ``gap``, ``partial_beat``
   * - reset
     - ``reset_in_traffic``, ``access_first_cycle``, ``beat_first_cycle``
   * - shadow and ownership
     - ``shadow_write_going_live``, ``shadow_write_held``,
       ``shadow_write_refused``, ``arm_refused``, ``arm_cancel``,
       ``commit_refused``, ``commit_accepted``, ``ram_access_held``
   * - register port
     - ``enable_mid_stream``, ``partial_strobe``, ``unprivileged_write``,
       ``status_clear``, ``clear_in_event_clock``

Covariance estimator unit test
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make test-cov`` runs ``ayb_cov`` alone (``dv/unit/cov``). The testbench drives
valid beats with gaps, one hashed snapshot vector per beat (full-scale corners in
one window), the engine commands, and a solver model that reads the rows of each
hand-over in random order and at a random rate and then releases it.
``cov_expect.py`` replays the window rules of the specification on the log and
rebuilds every window's sums as exact integers with NumPy. The scenario holds a
counter preset and wrap, RUN at the shortest interval, a late release that
defers the next start, aborts in a window, in a read-out and early and late in
the last pass, and resets in a window, a last pass and a read-out, each followed
by a SINGLE write and a valid beat in the first cycle out of reset.

The script checks window starts, ends and their counter index, late starts and
the window-active level. Every row read must equal the exact sum, arrive two
cycles after its request and be read once in a released read-out. Every
estimator output must be low in reset. The last write-back of a handed-over
window must be at most 144 cycles after its window-end beat, and
``cov_win_ready`` must rise exactly 142 cycles after that beat. The run fails
unless each disturbance happened and was followed by a completed read-out.

Solver unit test
~~~~~~~~~~~~~~~~

``make test-solver`` builds ``ayb_solver`` with its testbench (``dv/unit/solver``)
and runs it twice. The first run holds the cases of *Weight solver* (section
Verification). The second (``run_solver.py --set corner``) starts from random
power-up state (seed 3) and runs back to back cases that fail at a chosen index
or in one beam's own solve, with clean solves after them. A third run drives the
constraint check (``ayb_solver_check``) alone, because solves do not reach its
tolerance (see below).

Every solve is checked against the bit-accurate model (status word, 64 weights
and exponent of each beam, fallback to the committed quiescent set), and
SOLVE_CYCLES against the specified value less the 12 clocks by which the
testbench hands over earlier, plus the held cycles that the testbench's model
of the bank port predicts for its holds. Its bank takes a write only while the
beam is adaptive and its hold is low, and every beam taking part must take
exactly 65 writes in order and one done pulse in the cycle after its scale. A
beam made manual during its writes must keep exactly the words of the leave
rules. The first run makes beam 0 manual at its weight 19 and at its last
weight, and beam 1 at its first weight and at its weight 40. A beam that solves is also
checked against SciPy and its constraints, in double precision and with the
exact integer test of *Weight solver* (section Constraint check). For a beam
that the model gives cause 5, the testbench repeats the exact test on the
result that the model refused and expects the same missed constraints. Cases
built for an outcome check that the model still gives the pivot index and
causes that the case was built for. The first run ends with seven such solves:

* column 1 of beam 0 (K = 2) equal to column 0, with f[1] different from f[0],
  which gives cause 5 on beam 0 alone,
* the same beam made manual at its weight 19, which reads cause 0 and keeps
  quiescent words 0 to 19,
* column 1 of beam 1 (K = 3) equal to column 0, with random holds, cause 5 on
  beam 1 alone,
* four solves with random K, look directions, interferers (one to three, 40
  to 60 dB above the noise) and LOADING 2^16 to 2^20, which must pass the
  check on both beams.

The diagonal update and the right-hand-side row of index p belong to lane
p mod 8, so rows 7, 15, ..., 63 are the last lane's. The corner matrices are
built in three ways:

* a dead tap, whose snapshot column is zero, gives an exactly zero pivot at its
  index with zero loading
* a cleared diagonal entry with the row kept gives a negative pivot at that
  index, reached only through the updates of earlier sweeps
* a growth block on rows 0..31 (L' D L'^H with -8 below the diagonal of L' and
  D = 2^20) factors exactly, but a constraint on those rows overflows its own
  substitution, while a beam whose constraints lie on rows 32..63 solves normally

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
   * - dead tap 63, holds at the first words, the last weights and the scales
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
   * - abort 13,502 clocks after the hand-over, in the bank writes, then K 1 on
       both beams
     - LOADING 2^20
     - no write after the abort, then a clean solve
   * - reset 10,000 clocks after the hand-over, in the last sweeps, then K 2
       and 3
     - configuration written again after the reset
     - solver idle after the reset, then a clean solve
   * - growth block with beam 0 alone (K = 2 on rows 29 and 31), then beam 1
       alone
     - window covariance for the second
     - cause 3 on beam 0, then a clean solve of beam 1
   * - growth block with beam 1 alone (K = 1 on row 31), then beam 0 alone
     - holds at every word of beam 1 in the first
     - cause 3 on beam 1, then a clean solve of beam 0
   * - beam 0 alone with holds at every word
     - LOADING 2^20
     - clean solve, 65 writes taken
   * - abort 12,990 clocks after the hand-over, while beam 0 reads C (equal
       columns 0 and 1), then abort 13,430 clocks after it, while beam 1 reads
       its quiescent words, then K 4 on both beams
     - LOADING 2^20
     - no write after either abort, then a clean solve with no check result
       left from before

The constraint check runs alone in ``tb_check`` (``run_check.py``) on 272 pairs
of beam passes, beam 0 and then beam 1 after one clear, with the terms in the
order of the write unit. The expected fault bit of each beam is the bit-exact
model's test on the same C, W, f, E and K. The vectors are:

* random C, W and f, mostly far from the tolerance, and zero weights, for which
  d = -f 2^(31 - E),
* one column with |d| within 10^-5 of 2^37 and the others well inside it, with
  E from -5 to 31 and any K, so the column near the tolerance may be unchecked,
* d on and next to the tolerance, for example 2^37 and 2^37 + 1 on either axis,
  (2^37, 1) and (2^37 - 1, 2^19) against (2^37 - 1, 2^19 - 1), at E = 31, 24,
  16 and -4 where the grid of d allows,
* responses beyond the width of P at E = -32, -22 and -21,
* a flush during beam 0's pass, before and during the squares of a column.

239 of the 544 beam passes miss. A column is given any P by dividing it over
its first 62 terms and settling the rest on two terms whose weights are 256
and 1.

The float operators have their own testbench (``make test-fp``), described in
*Weight solver arithmetic*, section Verification.

Register header
~~~~~~~~~~~~~~~

``make header-check`` builds a C program with ``sw/ayb_regs.h`` under GCC
(``-std=c99 -Wall -Werror``). It prints every name that the header shares with
the localparams of ``ayb_regmap.vh`` and ``ayb_params.vh``, and the address
helpers for every element and for the first, second and last words of the
beam windows. ``sw/check_header.py`` compares each value with the one it
computes from the include files. A missing name, a different value, an
unparsed include line, a compile error or a missing compiler fails the target.

Column buffer schedule checks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The column buffers place every lane result by its tag alone, and most entries
have one lane as their only writer (*Weight solver*, section Column buffers).
These assertions hold the schedule that makes this safe. They run in ``make
test-solver`` and in every top-level test. Each has a deliberate checker fault
(row) that must make it fire.

.. list-table::
   :header-rows: 1
   :widths: 32 12 46 10

   * - property
     - checker
     - rule
     - row
   * - ``a_column_result_owned``, ``a_column_load_owned``
     - colbuf
     - a pivot-column result, and a load of column 0, comes from the lane that
       keeps its distance from the pivot
     - A01, A02
   * - ``a_row_result_owned``, ``a_gram_result_owned``, ``a_scaled_z_owned``
     - colbuf
     - a diagonal, scaled-row, Gram or scaled-Z result comes from the lane that
       owns its row (index mod 8, Gram index below 20, zq[c] from lane c)
     - A03 to A05
   * - ``a_pivot_row_one_lane``, ``a_pivot_diag_one_lane``
     - colbuf
     - at most one lane per cycle returns a pivot-row result or the diagonal of
       the next pivot
     - A06, A07
   * - ``a_t_one_writer_per_row``
     - colbuf
     - no row of T has two writers in one cycle, counting the lanes and the
       port of the back-substitution and write units
     - A08
   * - ``a_t_read_one_beam``
     - colbuf
     - all lanes that read T in a cycle read the same beam
     - A09
   * - ``a_diag_read_owned``, ``a_gram_read_owned``, ``a_z_read_owned``
     - colbuf
     - a lane reads D, the Gram sums and the next Z only in its own rows
     - A10 to A12
   * - ``a_a_cur_read_not_pivot``, ``a_a_nxt_read_not_pivot``
     - seq
     - no issued operation takes entry 0 of either pivot column, which the
       buffers return as zero
     - A13, A14
   * - ``a_pivot_holds_in_flight``
     - seq
     - the pivot index does not change while an operation of the lane is issued
       or in the lane pipeline
     - A15, A20
   * - ``a_command_when_quiet``
     - sched
     - a lane command only after the sequencers and the back substitution have
       been idle with no command for 12 cycles
     - A16
   * - ``a_one_command``
     - sched
     - at most one lane command per cycle (sweep, T = Z g or back substitution)
     - A17
   * - ``a_pivot_moves_with_sweep``, ``a_pivot_in_range``
     - sched
     - the pivot index changes only with a sweep start and stays at or below 64
     - A18, A19
   * - ``a_result_after_pipe``, ``a_result_tag_after_pipe``
     - lane
     - every issued operation returns with its tag exactly 12 cycles later,
       unless a flush comes in between
     - A21, A22

The last three groups are the lane model and the assumptions of the schedule
proof (see *Formal verification*).

Bank port checks
~~~~~~~~~~~~~~~~

The solver's port to the weight bank is registered, and a write waits on the
port while the bank holds its beam. The solver checker holds the port to these
rules in ``make test-solver`` and in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 32 12 46 10

   * - property
     - checker
     - rule
     - row
   * - ``a_held_write_stays``, ``a_held_port_stable``
     - solver
     - a write held by the bank stays on the port, with beam, address, data and
       TTD unchanged, until a cycle with the hold low
     - A23, A24
   * - ``a_weight_in_order``, ``a_scale_after_weights``
     - solver
     - a beam's taken writes are weight 0 to 63 in order and then its scale
     - A25, A26
   * - ``a_done_after_scale``, ``a_scale_gives_done``
     - solver
     - a done pulse comes exactly in the cycle after the bank takes a scale
       write, for that beam
     - A27, A28
   * - ``a_no_write_after_leave``
     - solver
     - a beam writes nothing after a cycle in which it has left with a write on
       the port
     - none
   * - ``a_beam0_writes_at_end``, ``a_beam1_writes_at_end``
     - solver
     - at the end of a write phase without an abort, a beam that still takes
       part has taken 65 writes, and one that did not take part none
     - none

The last two groups need a beam to leave during the write phase, which only
the top-level tests do, so they have no fault row.

The faults are kept in ``dv/mutants/checker_faults.tsv`` in the format of the
mutant table, never in the product. ``make mutants-checkers`` runs them outside
CI with the mutant runner (see *Mutation test*). It runs ``make test-solver`` on
the unchanged RTL first, then each row in its own copy, one at a time. A fault
often breaks several assertions in one cycle, so each simulation runs on until
500 assertions have failed (``+verilator+error+limit+500``). A row counts only
when its own assertion is among those that failed in the first cycle in which
any failed. A row is ``other-kill`` when its assertion is not among them or the
test fails with no assertion, and ``undecided`` when its simulation ends within
that first cycle. Both fail the target.

A15 shortens both drains of the solver control to four cycles, so the control
starts the next sweep while results are still in flight and
``a_command_when_quiet`` fails in the same cycle as
``a_pivot_holds_in_flight``. A20 shows the pivot hold alone, with the pivot
index changed at the sequencers' input for one cycle. A16 is the fault of M03
in the mutant table.

Gate-level tests
~~~~~~~~~~~~~~~~

The whole block is too large for one flat netlist in the simulator, so the
netlist is tested one unit at a time, outside CI and after ``make synth``.
``make gate-test-<unit>`` places the unit's netlist in the top-level testbench
with the rest in RTL and runs one test with the checks of ``make test-top``.
``make gate-test`` runs every unit and ``make gate-test-solver-parts`` the
solver's parts one at a time.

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
   * - ``ayb_solver`` and each of its parts
     - ``adapt_sinr1`` seed 1
     - ``ayb_solver_chk``, ``ayb_solver_sched_chk``, ``ayb_solver_lane_chk``,
       ``ayb_solver_seq_chk``, ``ayb_solver_colbuf_chk``,
       ``ayb_cfg_store_mirror_chk``, as far as they are bound inside the part
   * - ``ayb_combiner``
     - ``random_config`` seed 1
     - ``ayb_combiner_chk``

Checkers bound inside a unit look at nets that synthesis renames or removes, so
their binds are dropped from that build and listed in ``dropped_binds.txt``.
The solver's shell keeps ``ayb_solver_chk``, which reads the solver's ports and
nets between its parts, and drops ``ayb_solver_sched_chk``. A net of a kept bind
that the netlist splits into single bits (``ctl_part``) is connected bit by
bit. ``ayb_solver_seq_chk`` stays bound to
the glue module ``dv/gate/ayb_solver_seq.v``, which instantiates the netlist of
its ``LANE`` (one mapped part per ``LANE`` value).

Each build stitches the unit's netlists, flattens them to standard cells while
keeping repeated modules (tap product, combiner lane, ingest calibration and
alignment line, covariance MAC, solver lane) as modules, and writes every cell
as the function of its ASAP7 Liberty model (``dv/gate/cell_functions.py``, RVT,
typical corner). Verilator compiles each repeated module once into a library
that all its instances share. The build runs under a memory cap
(``GATE_MEMORY_GB``, 7 GB by default, 5 GB while a layout runs) and a time limit
of 45 minutes, and the simulation under 2 hours. A missing netlist, a tool
error, a cap or limit exceeded, a simulation error or any model mismatch fails
the target.

We do not use the platform's Verilog cell models in Verilator. Their flops are
built from user-defined primitives whose outputs change at once on the clock
edge in Verilator 5.052, so two flops in a row pass data in one clock (the
weight-bank netlist failed ``swap_manual`` on ``a_bvalid_needs_beat`` with
them). ``make gate-reset`` runs in Icarus Verilog and uses the platform models.
It starts each unit's netlist from unknown state inside the RTL of the rest and
checks every control output (both TVALIDs and TUSERs, PREADY, PSLVERR, IRQ) in
every cycle from the release of reset, with an APB access in the first cycle
and streaming beats on both beams.

Other checks
~~~~~~~~~~~~

Line and branch coverage and its exclusions are in *Code coverage*, the proofs
in *Formal verification*, and the mutant table in *Mutation test*.

Results
-------

These are the results of runs on the present RTL. Rows that name single
entries were run through ``dv/tb/run_tests.py``, the runner of ``make
test-top``, on a build of ``make tb-build``, not as a whole ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 24 52 24

   * - item
     - result
     - make target
   * - CI test run
     - passed, 149 top-level runs (every entry of ``TB_TESTS``) and the unit
       testbenches, in this revision's run of ``.ci/run``
     - ``make test``
   * - latency
     - 18 clocks on every output beat of every top-level test
     - ``make test-top``
   * - combiner output
     - bit-exact in every top-level test
     - ``make test-top``
   * - output SINR
     - within 0.02 dB of the double-precision solution in all 351 solved beams
       of this revision's CI run
     - ``make test-top``
   * - constraints
     - within 2^(E - 8) for every beam that goes live with its solution, and
       cause 5 with the quiescent set for every beam whose refused result the
       checker finds outside it
     - ``make test-top``
   * - SOLVE_CYCLES and adaptation time
     - 13,743 with both beams, 13,677 with beam 0 alone, 13,679 with beam 1
       alone and 13,618 with none, each as specified, so at most 13,743 clocks
       from window end to weights live with SWAP_OFFSET 0
     - ``make test-top``
   * - streaming entries
     - all 65 runs pass with the exact-cycle streaming model, 800,493 checks,
       32 of 32 cover points, in this revision's CI run
     - ``make test-top``
   * - adaptive entries
     - all 82 runs pass with the present adaptive checker and no ``KNOWN``
       check, 1,741,396 checks, in this revision's CI run
     - ``make test-top``
   * - model self-test
     - passed after the checker rules were closed
     - ``make test-model-adaptive``
   * - solver unit test
     - 469, 378 and 272 checks pass in the three runs, none fail
     - ``make test-solver``
   * - RAM read-data rule
     - with the RAM models of this revision, ``test-cov`` passes 1,452
       checks, ``test-solver`` 314 and 338, and ``adapt_sinr1``,
       ``adapt_fallback_qw``, ``regs_strobe_c`` and ``adapt_commit_rules``
       pass on seed 1. ``adapt_sinr1`` seed 1 also passes with ``TB_MACROS=1``
       (17,518 checks)
     - ``make test-cov``, ``make test-solver``, ``make test-top`` entries
   * - checker faults
     - all 22 rows fire their assertion in the first failing cycle. The
       baseline passed with 193 and 280 checks, and a row took 41 to 130 s.
       The six bank port rows (A23 to A28), added later, were run alone with
       the runner's ``--table`` and ``--error-limit 500`` options, and each
       fires its assertion in the first failing cycle (90 to 260 s a row)
     - ``make mutants-checkers``
   * - formal properties
     - all five groups proved
     - ``make formal``
   * - coverage
     - lines 2,509 of 2,509 (100.0%), branches 1,215 of 1,218 (99.8%), 32 of
       32 cover points, in this revision's CI run
     - ``make coverage``
   * - mutants
     - 37 of 39 rows killed, M21 and M24 proved equivalent, none left
       unexplained, in this revision's CI run
     - ``make mutants-ci``
   * - gate level, one test per netlist
     - passes for the solver's write unit and control from netlists of this
       revision's RTL (``adapt_sinr1``, 17,518 checks each). The other runs
       were made before this revision's change to those two parts, which were
       RTL beside them. They pass for the top's own logic, the register file,
       weight bank, pre-steering, ingest, the combiner with all 256 tap
       products, the covariance estimator and every other solver part one at a
       time (``adapt_sinr1``, 9,578 checks each)
     - ``make gate-test-ayb_solver_write``, ``make gate-test-ayb_solver_ctrl``,
       ``make gate-test``, ``make gate-test-solver-parts``
   * - gate level, write unit and control, further tests
     - ``adapt_clear_both`` (3,785 checks) and ``adapt_hold_sweep`` (5,577
       checks, SOLVE_CYCLES 13,232 to 13,238 after the holds) pass on seed 1
       with either netlist in place of its RTL. They were run through
       ``dv/tb/run_tests.py`` on the testbench that the gate-level target had
       built
     - ``make gate-test-ayb_solver_write``, ``make gate-test-ayb_solver_ctrl``
       (build)
   * - gate level, control outputs after reset from unknown state
     - known in all 75 checked cycles of the write unit's and the control's
       runs from netlists of this revision's RTL, and of every earlier run,
       made with the earlier write unit and control in RTL: top, register
       file, weight bank, pre-steering, the combiner with RTL tap products and
       every other solver part one at a time
     - ``make gate-reset-ayb_solver_write``, ``make gate-reset-ayb_solver_ctrl``,
       ``make gate-reset``, ``make gate-reset-solver-parts``

The soak ran every top-level test whose stimulus depends on ``+SEED`` on
seeds 1 to 10. The seed starts both generators of the testbench, one for test
decisions and register data and one for lane data and gaps, and selects the
scenario that an ``adapt_*`` test replays. Every test but ``round_floor`` takes
its stimulus from at least one of these. We left out ``round_floor`` alone,
because its lane patterns and writes are fixed and its seed changes only the
power-up state.

The first run took the 83 tests of revision ``8f131c1``. The second took the
two tests added since (``adapt_hold_sweep``, ``adapt_meet_meta``) on the
revision that also brought the registered bank port of the solver's write unit.
Of the 83 tests of the first run, only the 13 adaptive tests that meet the
write phase (``adapt_meet_done_both``, ``adapt_meet_abort_both``,
``adapt_meet_point_both``, ``adapt_clear_both``, ``adapt_clear_alone``,
``adapt_clear_swap``, ``adapt_gap_clear``, ``adapt_gap_late``,
``adapt_leave_fault``, ``adapt_meet_solve_end_beam1``,
``adapt_meet_done_beam1``, ``adapt_time`` and ``adapt_sinr1``) were soaked again
on that RTL, on seeds 3 to 10 beside the CI seeds 1 and 2, in a third run
(``nice -n 10 make test-soak SOAK_FIRST=3 SOAK_SEEDS=8 TB_PAR=3 TB_JOBS=3
SOAK_TESTS="..."`` on revision ``6decfa3``). All 104 runs passed, with 926,256
checks and no ``KNOWN`` check, in about 40 minutes. The other 70 tests have not
been soaked on that RTL.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - item
     - first run
     - second run
   * - command
     - ``nice -n 15 make test-soak SOAK_SEEDS=10 TB_PAR=4 TB_JOBS=4
       SOAK_TESTS="..."``, with the 83 tests of the default list
     - the same, with ``SOAK_TESTS="adapt_hold_sweep adapt_meet_meta"``
   * - revision
     - ``8f131c1``
     - ``34985b3``
   * - tests and seeds
     - 83 tests (31 streaming, 52 adaptive), seeds 1 to 10
     - 2 adaptive tests, seeds 1 to 10
   * - runs
     - 830 of 830 planned
     - 20 of 20 planned
   * - passed
     - 830, with 14,225,035 checks and no ``KNOWN`` check
     - 20, with 172,990 checks and no ``KNOWN`` check
   * - failed
     - none
     - none
   * - wall time
     - 2 h 4 min
     - 12 min, of which 1.5 min made the scenarios of the 10 seeds

Both ran four simulations at a time beside layout runs.

None of these runs is on the present RTL, which adds the constraint check, the
estimator's registered high halves, the checker changes and the host's random
read data. On the present RTL every one of the 88 seed-dependent tests ran on
seeds 3 to 10, beside the CI seeds 1 and 2, in two runs on revision ``fb74ffc``,
whose RTL and testbench are those of this revision: ``make test-soak
SOAK_FIRST=3 SOAK_SEEDS=3 TB_PAR=3 TB_JOBS=4`` (264 runs, 4,449,627 checks,
about 17 minutes) and ``make test-soak SOAK_FIRST=6 SOAK_SEEDS=5`` with the same
options (440 runs, 7,422,604 checks, about 27 minutes), both beside a layout.
All 704 runs passed with no ``KNOWN`` check.

Figures measured by single tests on the present RTL:

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - test
     - result
   * - ``int_engine``
     - seeds 1 and 2 pass. The deferred start beat is in c + 403 with RUN taken
       in c + 6, and WINDOW_LATE is first seen by the read taken in c + 409
   * - ``int_edges``
     - 1,973 checks. Every bit reads clear one cycle before the cycle of
       *Interrupts* and set in it. SHADOW_BUSY reads low 1 and 9 cycles after a
       swap beat and high 2 and 8 cycles after it
   * - ``adapt_gap_mismatch``
     - 46,808 checks, all three solves bit-exact, 98,490 output samples of each
       beam compared. The SINGLE window's swap is on time on its target sample
       14,108 clocks after the window end
   * - ``adapt_meet_control``
     - 29,033 checks. WIN_INTERVAL 400 and 280 written while RUN is set put the
       next windows 25,600 and 17,920 cycles after the previous start
   * - ``adapt_range_fault``
     - 16,027 checks. Cause 4 on beam 0 and 0 on beam 1, 2,614 output samples
       of each beam match, beam 1's SINR 13.23 dB against 13.23 dB in double
       precision, BEAM0_OVERFLOW 0 in the cycle of the first saturated output
       beat and 1 in the cycle after
   * - ``adapt_full``
     - seeds 1 and 2 pass with 15,924 checks. ELEM_SAT reads 0 four cycles
       after the calibration write and 1 five cycles after it
   * - ``adapt_commit_bound``
     - 2,036 checks. COMMIT_BUSY reads 1 from 255 to 258 cycles after the end
       of the solve and 0 from 259 to 263
   * - ``adapt_commit_gap``, ``adapt_commit_point``, ``adapt_status_edges``
     - 20,782, 1,498 and 1,997 checks, every read at the specified cycle
   * - ``adapt_meet_done_both``
     - 3,024 checks. Commits nine and three cycles before a solve ends read
       COMMIT_BUSY clear 261 cycles after the end
   * - ``adapt_interval_behind``
     - 2,261 checks. The windows start 17,280, 17,344 and 19,264 beats after
       the start before. Of 472 constraint RAM reads, the one that met a copy
       waited 252 states and every other took 2. All 12 ENGINE_STATUS reads
       agree
   * - ``adapt_status_change``
     - 639 checks. SOLVE_STATUS reads 0x00200004, 0x00000000 and 0x00200004
       at the three changes
   * - ``adapt_meet_solve_end_beam1``, ``adapt_meet_done_beam1``
     - 10,941 and 1,625 checks
   * - ``adapt_abort_restart``
     - 16,873 checks. Both restarts start at the beat in c + 4, and
       ENGINE_STATUS reads 0x1 in c + 7 and c + 200 with no WINDOW_LATE
   * - ``adapt_leave_fault``
     - 1,124 checks. Beam 1 swaps late to its fallback, SOLVE_STATUS reads 0,
       and BEAM1_FAULT and BEAM1_DISCARD stay clear
   * - ``adapt_hold_sweep``
     - 5,577 checks in 12 solves. SOLVE_CYCLES reads 13,744, 13,745, 13,747
       and 13,750 after holds that move the write phase by 1, 2, 4 and 7
       cycles, and 13,743 after the three holds that move nothing

To show that the exact-cycle rules can fail, we ran altered copies of the
adaptive checker and the streaming model on the logs of the tests that read
each rule, each copy with one rule moved, mostly by one cycle. Every copy gave
at least one miss except ARM_CANCEL one cycle early, which no read can reach.
The copies are not kept. The log of ``adapt_hold_sweep`` gives 49 misses with
its ``H`` records removed, 30 and 24 with each record moved one cycle earlier
or later, and 14 with every record set for both beams.

Faults found by these tests and since fixed:

.. list-table::
   :header-rows: 1
   :widths: 40 24 36

   * - fault
     - found by
     - fix
   * - a late automatic swap came one beat after the cycle of the last shadow
       write
     - the runs of the meeting tests
     - weight bank
   * - a clear of ADAPTIVE in the cycle of the last write, an abort one cycle
       after it and a commit three cycles after a window start had the wrong
       outcome
     - ``adapt_meet_last``, ``adapt_meet_commit``
     - solver and configuration store
   * - a commit that waited for a solve was missed when SINGLE followed the end
       of the solve by one cycle
     - ``adapt_meet_done_both``
     - the solver control reports the engine idle from the second cycle after
       the last write (*Weight solver*, section Configuration point and
       prefetch)
   * - the streaming model raised BEAMb_COMMIT at the commit request
     - ``make test-soak`` (``regs_strobe``)
     - streaming model

Limits and open checks
----------------------

*Known issues* (section Weaknesses) lists these limits, which are not repeated
here:

* the seeds that CI runs, and the tests not soaked since the write unit's
  registered bank port
* the engine outcomes and constraint RAM reads that the streaming model leaves
  open once the engine has run, and the bounds to which the testbench checks
  them
* ARM_CANCEL and DISCARD read only from their first set cycle
* the deferred start behind a read-out, reached by no adaptive run
* ENGINE_STATUS edges, abort shadow words, reported beams and restarts after an
  abort, each driven by one test
* a non-finite result of one beam's own solve, driven only by the solver unit
  test, and pivot 63 reached only with directed lane data
* the lane schedule proof and its assumptions
* coverage types and the four solver branches not hit
* the gate-level runs not made and the checkers dropped at gate level
* header macros without a localparam

Further limits:

* No run of ``make test-top`` over the present 139 entries is recorded. The CI
  run of 132 entries predates seven tests (``adapt_interval_behind``,
  ``adapt_status_change``, ``adapt_meet_solve_end_beam1``,
  ``adapt_meet_done_beam1``, ``int_edges``, ``adapt_abort_restart``,
  ``adapt_leave_fault``), the exact-cycle streaming model, the closed rules of
  the adaptive checker and the bound of 511 wait states. The 63 streaming runs
  were made with the exact-cycle model but before that bound.
* The adaptive checker with the forced hold rule passed seed 1 of every
  adaptive test on the RTL before the registered bank port of the write unit,
  and printed the same report as the checker before it on the 52 logs without
  a forced hold. On the RTL with the registered port it has run on
  ``adapt_hold_sweep``, ``adapt_time``, ``adapt_meet_done_both`` and
  ``adapt_clear_both``. The 24 runs on seed 2 last passed in the CI run, with
  the checker of that time.
* The adaptive checker holds an accepted shadow write only within a bound
  (``WAITS_MAX`` of the streaming model), because it does not model the shadow
  holds. Every other access class it holds to the exact cycle.
* The adaptive checker leaves BEAMb_OVERFLOW open for an output sample whose
  expected bank holds words of either value or whose ``tuser`` bank bit differs
  from the expected one. The bank mismatch fails the run by itself.
* Only ``int_edges`` reads registers at the edges of the streaming status bits.
  The other streaming tests read no register in the cycles around an event.
* When the checker's commit and constraint RAM rules were closed, no adaptive
  test but ``adapt_interval_behind`` requested a commit while an earlier copy
  ran, and only ``adapt_fallback_qw``, ``adapt_commit_rules`` and
  ``adapt_partial_update`` read the constraint RAMs besides it (16 reads, each
  with 2 wait states).
* The configuration store proof takes ``eng_idle`` as a free input, so the idle
  report of the solver control is checked in simulation only.
* The soak checks each log alone, so it counts no cover points over its set.
* The covariance unit test figures of this revision were not recorded, only
  its pass in ``make test``.
