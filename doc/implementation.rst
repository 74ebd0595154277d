Synthesis and layout
====================

The block is mapped to ASAP7 standard cells and RAM macros through the OpenROAD
flow at 360 MHz (2,778 ps). We synthesize and time the whole block in parts, and
lay it out unit by unit, because at about 7.0 million cells it is far above what
one layout run can take on the machines we use.

Synthesis
---------

``make synth`` runs the Yosys step of the OpenROAD flow (slang frontend, ABC area
script) on ASAP7 and times the result in OpenSTA at the slow corner before
placement. Only data pins are timed there, because resets are unbuffered until
placement. The slang frontend gives every instance its own module, so a run of the
whole block would map each repeated module once per instance, and a flat run of
the whole block does not fit this machine. The block is therefore synthesized in
parts, each in its own flow run with the parts below it as black boxes:

- each repeated module once: the combiner's tap product ``ayb_cmb_prod`` (256
  instances) and lane ``ayb_cmb_lane`` (4), the ingest calibration
  ``ayb_ingest_cal`` (32) and alignment line ``ayb_ingest_align`` (16), the
  covariance MAC ``ayb_cov_mac`` (33) and the solver lane ``ayb_solver_lane`` (8),
- the solver's column buffers ``ayb_solver_colbuf``,
- every unit and the top around them, with those modules, or the units, as
  black boxes.

The netlist of a repeated module keeps its name, and ``syn/config.mk`` gives each
part the parameters with which its parent instantiates it (the solver lane's
13-bit tags). Layout runs (``make pnr``) do not use these black boxes.

``syn/stitch.sh`` joins the netlists into one hierarchical netlist of ``ayb_top``,
which OpenSTA times as a whole, so the paths between units are timed too. The
repeated parts (tap product, ingest calibration and alignment line, covariance
MAC and solver lane) are the exceptions. Their flat copies (about 5.6 million
cells together) do not fit the timer's 7 GB beside the rest of the block, so
each is timed alone and enters the block as a timing model that OpenSTA writes
from its netlist. Its register-to-register slack comes from its own run, and its
counts, macros included, are multiplied by its instances. ``make synth`` fails on
a missing netlist or report, a parse error, a black box, or a path from an input
port to an output port without a register. ``SYNTH_TOP=ayb_<unit>`` runs the same flow for one unit.

The reset synchronizer's output drives only reset pins, some 63,000 of them on
one unbuffered net, and those wait for the buffered reset tree of a layout. Its
other paths are timed like any other.

The column buffers are mostly the eight lanes' 64:1 operand muxes. `make synth
SYNTH_TOP=ayb_solver_colbuf` maps them to 425,156 cells (31,396 flops,
50,952 um2, +1,133 ps of setup slack), with ABC's area script at a peak of 4.4 GB
in 15 minutes. Before they were restructured they were 754,897 cells, mapped by
the speed script.

Figures of the whole block from ``make synth`` (slow corner, 2,778 ps, before
placement; slack of data pins):

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - flops
     - macros
     - area (um2)
     - worst setup slack (ps)
   * - ingest
     - 736,285
     - 42,454
     - 0
     - 85,560
     - +1,681
   * - pre-steering
     - 283,511
     - 19,463
     - 0
     - 35,154
     - +2,233
   * - combiner
     - 4,183,893
     - 84,518
     - 0
     - 461,251
     - +1,737
   * - weight bank
     - 62,599
     - 8,820
     - 0
     - 8,570
     - +631
   * - covariance estimator
     - 552,492
     - 24,024
     - 13
     - 83,614
     - +1,411
   * - solver
     - 1,223,057
     - 111,944
     - 20
     - 158,507
     - +1,064
   * - register file
     - 5,473
     - 783
     - 0
     - 750
     - +1,076
   * - reset synchronizer
     - 5
     - 2
     - 0
     - 1
     - +2,589
   * - whole block
     - 7,047,315
     - 292,008
     - 33
     - 833,407
     - +631

The worst path runs from the APB address (``paddr``) through the register file's
decode into a weight-bank word of the host's shadow write. The timing run
peaks at about 6.5 GB in OpenSTA.

The block has no path from an input port to an output port without a register.
A unit can have one, because its ports face flops of the neighbouring units, but
such a path shares the clock period with the logic on both sides of it. ``make
synth SYNTH_TOP=<unit>`` lists every output port of the unit that one of its
input ports reaches without a register, and gives the slack of the worst path
into that port under the SDC's port delays (917 ps on each side, slow corner,
before placement). The ingest, pre-steering, combiner and covariance estimator
have none, and neither has the solver's write unit (``make synth
SYNTH_TOP=ayb_solver_write``). The others:

.. list-table::
   :header-rows: 1
   :widths: 18 32 34 16

   * - unit
     - input port
     - output port
     - slack (ps)
   * - weight bank
     - ``reg_wb_addr``
     - ``wb_reg_err``
     - +590
   * - weight bank
     - ``reg_wb_addr``
     - ``wb_reg_ready``
     - +637
   * - solver
     - ``reg_sol_addr``
     - ``sol_reg_ready``
     - +504
   * - solver
     - ``reg_sol_addr``
     - ``sol_reg_err``
     - +518
   * - solver
     - ``reg_beam_adaptive``
     - ``sol_busy``
     - +654
   * - register file
     - ``paddr``
     - ``reg_wb_sel``
     - +642
   * - register file
     - ``paddr``
     - ``reg_sol_sel``
     - +710
   * - register file
     - ``paddr``, ``pwdata``, ``pstrb``, ``pwrite``
     - each bit of ``reg_wb_addr``, ``reg_sol_addr``, ``reg_wb_wdata``,
       ``reg_sol_wdata``, ``reg_wb_strb``, ``reg_sol_strb``, ``reg_wb_write``
       and ``reg_sol_write`` (104 ports)
     - +873

The register file passes each APB request to the weight bank and the solver
without a register, and the ready and error answers of both come back through
their own decode to flops of the register file. The block's worst path above
starts on the same request path.

Place and route
---------------

``make pnr PNR_TOP=<module> PNR_PARAMS="<parameter>=<value> ..."`` runs the
OpenROAD flow on ASAP7 from synthesis to the routed design, in its own folder
under ``build/pnr/``. Every module is laid out from one configuration
(``syn/config.mk``) and one SDC (``syn/constraint.sdc``): a 2,778 ps clock with 50 ps
uncertainty, and on every port but the clock a maximum input or output delay of
917 ps and a minimum of 20 ps. In the block every port of a unit faces a flop of
a neighbouring unit on the same balanced clock tree, so the port delays are
referenced to the clock at the first flop of the module (``-reference_pin``).
After clock tree synthesis a port's delay starts at the tree's insertion delay,
not at the ideal edge. The clock tree stage repairs hold to a 25 ps margin in
``syn/pnr_hold.tcl``, with a budget of hold buffers up to the cell count instead of
the flow's fifth of it. RAM macros are placed by the flow's macro placer inside a
square fence at the centre of the core (``syn/pnr_macro_fence.tcl``) of twice their
area with halos, so that the clock tree to their clock pins does not span the die.
The covariance estimator is the exception. Its RAM macros and blocks are placed
from ``syn/pnr_cov_macros.tcl`` in two columns on the die edges, with no two RAM
pin edges facing each other, because inside the fence two facing pin edges left
a channel that global routing could not clear.

After routing, the flow extracts parasitics and times the design at the slow
(WC) and fast (BC) corners, and ``syn/pnr_report.py`` prints the figures below. It
fails on a negative slack, an unrouted net, a DRC violation, a port without
delays, port delays that lost the reference pin in the final SDC, or a report it
cannot read. A second table gives, at each corner, the insertion delay that the
reference pin sees (from the fastest and the slowest path) and the worst setup
and hold slack of a path from an input port to a flop and from a flop to an
output port. ``make pnr-report`` prints both tables for every layout in the build
folder.

The whole block is about 7.0 million cells (``make synth``), so it is laid out unit
by unit. A unit of at most 40,000 synthesized cells is laid out whole. A larger
one is laid out at a reduced size, set by its own parameter in the same RTL
(``NUM_ELEM``, ``NUM_DOF``, ``NUM_MAC``, whose defaults are the full size), or as its
repeated sub-modules and its control part where one slice is over the limit.

.. list-table::
   :header-rows: 1

   * - unit
     - laid out
     - cells
     - setup WC (ps)
     - hold WC (ps)
     - setup BC (ps)
     - hold BC (ps)
     - routed
     - DRC
     - make target
   * - register file
     - whole
     - 5,473
     - +474
     - +66
     - +704
     - +19
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_regs``
   * - pre-steering
     - ``NUM_ELEM=1``
     - 17,737
     - +552
     - +78
     - +1,257
     - +10
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_presteer PNR_PARAMS="NUM_ELEM=1"``
   * - element ingest
     - calibration multiplier ``ayb_ingest_cal``
     - 13,880
     - +623
     - +78
     - +1,248
     - +21
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_ingest_cal``
   * - element ingest
     - alignment line ``ayb_ingest_align``
     - 18,172
     - +575
     - +84
     - +1,246
     - +21
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_ingest_align``
   * - combiner
     - one lane ``ayb_cmb_lane``, ``NUM_DOF=1`` (a)
     - 16,828
     - +1,147
     - +81
     - +1,502
     - +19
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_cmb_lane PNR_PARAMS="NUM_DOF=1"``
   * - combiner
     - last adder tree level ``ayb_cmb_add_level``, ``COUNT=4 IN_W=38``
     - 1,308
     - +1,354
     - +74
     - +1,600
     - +21
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_cmb_add_level PNR_PARAMS="COUNT=4 IN_W=38"``
   * - combiner
     - first adder tree level ``ayb_cmb_add_level``, ``COUNT=32 IN_W=33`` (b)
     - 7,604
     - +1,139
     - +65
     - +1,506
     - +21
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_cmb_add_level PNR_PARAMS="COUNT=32 IN_W=33"``
   * - combiner
     - output rounding ``ayb_cmb_round``
     - 798
     - +1,179
     - +81
     - +1,530
     - +20
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_cmb_round``
   * - weight bank
     - ``NUM_DOF=8``
     - 13,286
     - +305
     - +69
     - +626
     - +17
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_wbank PNR_PARAMS="NUM_DOF=8"``
   * - covariance estimator
     - one MAC ``ayb_cov_mac`` as a block
     - 15,745
     - +599
     - +74
     - +1,252
     - +19
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_cov_mac PNR_BLOCK=1``
   * - covariance estimator
     - window control ``ayb_cov_win`` as a block
     - 411
     - +423
     - +79
     - +688
     - +22
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_cov_win PNR_BLOCK=1``
   * - covariance estimator
     - ``NUM_MAC=1`` with its 13 RAM macros, MAC and window control as blocks (d)
     - 32,498
     - +534
     - +80
     - +1,197
     - +13
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_cov PNR_PARAMS="NUM_MAC=1" PNR_MACROS="ayb_cov_mac ayb_cov_win"``
   * - weight solver
     - control ``ayb_solver_ctrl``
     - 1,463
     - +514
     - +66
     - +725
     - +21
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_solver_ctrl``
   * - weight solver
     - sequencer ``ayb_solver_seq``
     - 1,177
     - +1,252
     - +80
     - +1,558
     - +20
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_solver_seq``
   * - weight solver
     - float multiplier ``ayb_fp_mul`` as a block
     - 5,765
     - +712
     - +80
     - +1,297
     - +22
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_fp_mul PNR_BLOCK=1``
   * - weight solver
     - float adder ``ayb_fp_add`` as a block
     - 2,360
     - +802
     - +77
     - +1,368
     - +16
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_fp_add PNR_BLOCK=1``
   * - weight solver
     - fixed-to-float converter ``ayb_fp_from_fixed`` as a block
     - 1,617
     - +1,064
     - +73
     - +1,468
     - +23
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_fp_from_fixed PNR_BLOCK=1``
   * - weight solver
     - complex multiply-subtract from multiplier and adder blocks (e)
     - 461
     - +493
     - +62
     - +1,117
     - +21
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_fp_cmsub PNR_MACROS="ayb_fp_mul ayb_fp_add"``
   * - weight solver
     - write unit ``ayb_solver_write`` with its constraint check (f)
     - 38,943
     - +523
     - +48
     - +1,210
     - +2
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_solver_write``
   * - weight solver
     - pivot unit from multiplier and adder blocks
     - 2,795
     - +1,159
     - +52
     - +1,473
     - +9
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_solver_pivot PNR_MACROS="ayb_fp_mul ayb_fp_add"``
   * - weight solver
     - back substitution from float blocks (g)
     - 17,658
     - second run stopped in detailed routing before a result, not counted as an attempt, +664 ps setup at WC and hold repaired to the 25 ps margin after global routing
     - 
     - 
     - 
     - no
     - 
     - ``make pnr PNR_TOP=ayb_solver_back PNR_MACROS="ayb_fp_mul ayb_fp_add"``
   * - weight solver
     - lane ``ayb_solver_lane``, ``TAG_W=13``, from float blocks (h)
     - 25,046
     - +338
     - +84
     - +1,122
     - +19
     - yes
     - 0
     - ``make pnr PNR_TOP=ayb_solver_lane PNR_PARAMS="TAG_W=13" PNR_MACROS="ayb_fp_mul ayb_fp_add"``
   * - weight solver
     - reciprocal square root ``ayb_fp_rsqrt`` from float blocks (i)
     - 2,057
     - not run
     - 
     - 
     - 
     - no
     - 
     - ``make pnr PNR_TOP=ayb_fp_rsqrt PNR_MACROS="ayb_fp_mul ayb_fp_add"``
   * - weight solver
     - configuration store ``ayb_cfg_store`` (c)
     - 57,159
     - not laid out, +517 ps setup at WC before placement
     - 
     - 
     - 
     - no
     - 
     - ``make synth SYNTH_TOP=ayb_cfg_store``
   * - weight solver
     - Gram unit ``ayb_solver_gram`` (c)
     - 51,097
     - not laid out, +679 ps setup at WC before placement
     - 
     - 
     - 
     - no
     - 
     - ``make synth SYNTH_TOP=ayb_solver_gram``
   * - weight solver
     - load from multiplier, adder and fixed-to-float converter blocks (i)
     - 11,967
     - not run
     - 
     - 
     - 
     - no
     - 
     - ``make pnr PNR_TOP=ayb_solver_load PNR_MACROS="ayb_fp_mul ayb_fp_add ayb_fp_from_fixed"``
   * - weight solver
     - column buffers ``ayb_solver_colbuf`` (c)
     - 425,156
     - not laid out, +1,133 ps setup at WC before placement
     - 
     - 
     - 
     - no
     - 
     - ``make synth SYNTH_TOP=ayb_solver_colbuf``

Rows without a note were laid out in this revision from a clean folder, with
the present configuration and SDC. The notes mark rows that are not:

- (a) Flattened in synthesis, so the tree levels fed only by zero leaves fold
  away and the layout holds the tree's pipeline registers but not its adders.
- (b) A quarter of the level's 128 adders, with 1,601 ports on a die at 8%
  utilization. Hold repair after the clock tree inserted 3,255 buffers. The
  full-size level (``COUNT=128 IN_W=33``, 30,404 cells) missed after two
  attempts, because its detailed routing did not fit in memory.
- (c) Its own logic, outside its float operators and RAMs, stays above the
  40,000-cell limit, so it is not laid out and stands with its synthesis timing
  (``make synth``, which maps the Gram unit with its ten float operators, 94,705
  cells in all). The configuration store and the column buffers have no
  sub-modules but their RAMs.
- (d) In the first attempt the macro placer kept all 15 macros inside the centre
  fence, hold repair after the clock tree stopped at its buffer budget with
  37,099 buffers (519 ps of clock skew at WC to the port-fed flops on the die
  edge), and global routing stopped with an overflow of 20 in the 4 um channel
  where two RAM macros face each other with their pin edges. The passing layout
  places the macros from ``syn/pnr_cov_macros.tcl``, in two columns on the west
  and east die edges with their pin edges toward the die edge and the first RAM
  facing the MAC block across a 30 um channel, places the pins by region from
  ``syn/pnr_cov_pins.tcl``, and buffers clock wires over 60 um before hold
  repair (``syn/pnr_cov_cts.tcl``). Hold repair after the clock tree inserted
  28,046 buffers, global routing finished without overflow, and detailed
  routing took seven passes (12,546, 1,956, 1,264, 32, 2, 2 and 0 violations),
  42 minutes with six threads at a peak of 22.7 GB, with nothing else of size
  running. The whole run took 78 minutes.
- (e) Laid out before a parent's grid joined the RAM macros' M4 supply pins. It
  has no RAM macros, so its grid is the same.
- (f) From this revision's RTL, with the constraint check (``ayb_solver_check``,
  20,236 of the 38,943 cells) and every signal of the bank port from a flop, at
  15% utilization on a 171 um die. Hold repair after the clock tree inserted
  2,581 buffers, global routing finished with no overflow and no setup
  violation, and detailed routing took seven passes (6,136, 623, 341, 12, 1, 1
  and 0 violations), 23 minutes with four threads at a peak of 18.5 GB. The
  whole run took 81 minutes. ``make synth SYNTH_TOP=ayb_solver_write`` maps the
  unit to 38,943 cells (1,311 flops) with +966 ps of setup slack at the slow
  corner before placement, and no output port is reached from an input port
  without a register. The two earlier attempts were on earlier RTL without the
  check: the first (17,855 cells, no register on the bank port, 2%
  utilization) left -88 ps after global routing on the path from ``buf_t1`` to
  ``sol_wb_wdata`` and was killed by the out-of-memory killer in detailed
  routing at 15.2 GB, and the second (17,024 cells) ended without a result in
  detailed routing.
- (g) Second attempt, at 13% utilization (271 um die), where pin placement
  placed all 10,468 pins. Hold repair after the clock tree inserted 566
  buffers, and global routing finished with no overflow. The first attempt
  failed in pin placement at 40%.
- (h) With its 8 float blocks and 2 RAM macros on a 197 um die. Hold repair
  after the clock tree inserted 11,099 buffers. Detailed routing took five
  passes (5,021, 344, 101, 1 and 0 violations).
- (i) Not started. Three layouts ran at once, and the lane's detailed routing
  took 16.3 GB of the machine's 24 GB, so there was no room for another parent
  of float blocks that could finish before this revision's results were taken.

Cells of a part laid out from blocks count its own logic only. The rows still
running or not run are the next layouts to finish, and ``doc/known_issues.rst``
gives each miss and its best figure.

The port paths of this revision's layouts are below. The insertion delay is the
clock's arrival at the reference pin, read back from the fastest and the slowest
path from an input port. Each slack is the worst of the paths from an input port
to a flop or from a flop to an output port, so the ports are timed against the
reference pin at both corners after routing.

.. list-table::
   :header-rows: 1

   * - module
     - corner
     - insertion delay (ps)
     - setup, input (ps)
     - setup, output (ps)
     - hold, input (ps)
     - hold, output (ps)
   * - ``ayb_regs``
     - WC
     - 124 to 134
     - +633
     - +1,459
     - +78
     - +86
   * - ``ayb_regs``
     - BC
     - 70 to 76
     - +1,261
     - +1,644
     - +19
     - +25
   * - ``ayb_ingest_cal``
     - WC
     - 113 to 122
     - +623
     - +1,678
     - +78
     - +91
   * - ``ayb_ingest_cal``
     - BC
     - 66 to 72
     - +1,248
     - +1,749
     - +21
     - +28
   * - ``ayb_cmb_add_level`` ``COUNT=4 IN_W=38``
     - WC
     - 68 to 74
     - +1,354
     - +1,669
     - +74
     - +88
   * - ``ayb_cmb_add_level`` ``COUNT=4 IN_W=38``
     - BC
     - 38 to 42
     - +1,600
     - +1,747
     - +21
     - +26
   * - ``ayb_cmb_add_level`` ``COUNT=32 IN_W=33``
     - WC
     - 155 to 168
     - +1,139
     - +1,593
     - +65
     - +89
   * - ``ayb_cmb_add_level`` ``COUNT=32 IN_W=33``
     - BC
     - 98 to 107
     - +1,506
     - +1,719
     - +21
     - +27
   * - ``ayb_cmb_round``
     - WC
     - 79 to 86
     - +1,179
     - +1,677
     - +81
     - +93
   * - ``ayb_cmb_round``
     - BC
     - 40 to 42
     - +1,530
     - +1,750
     - +20
     - +28
   * - ``ayb_cov_win`` block
     - WC
     - 82 to 89
     - +1,197
     - +1,223
     - +79
     - +88
   * - ``ayb_cov_win`` block
     - BC
     - 41 to 44
     - +1,543
     - +1,547
     - +22
     - +26
   * - ``ayb_solver_ctrl``
     - WC
     - 138 to 149
     - +1,154
     - +1,424
     - +72
     - +86
   * - ``ayb_solver_ctrl``
     - BC
     - 68 to 72
     - +1,511
     - +1,632
     - +20
     - +24
   * - ``ayb_fp_mul`` block
     - WC
     - 113 to 122
     - +712
     - +1,659
     - +80
     - +90
   * - ``ayb_fp_mul`` block
     - BC
     - 59 to 64
     - +1,297
     - +1,742
     - +22
     - +27
   * - ``ayb_solver_seq``
     - WC
     - 113 to 127
     - +1,252
     - +1,609
     - +80
     - +87
   * - ``ayb_solver_seq``
     - BC
     - 53 to 60
     - +1,558
     - +1,717
     - +22
     - +25
   * - ``ayb_wbank`` ``NUM_DOF=8``
     - WC
     - 179 to 193
     - +355
     - +1,310
     - +69
     - +86
   * - ``ayb_wbank`` ``NUM_DOF=8``
     - BC
     - 108 to 117
     - +1,135
     - +1,575
     - +17
     - +23
   * - ``ayb_cmb_lane`` ``NUM_DOF=1``
     - WC
     - 139 to 153
     - +1,147
     - +1,662
     - +84
     - +87
   * - ``ayb_cmb_lane`` ``NUM_DOF=1``
     - BC
     - 84 to 92
     - +1,502
     - +1,747
     - +22
     - +26
   * - ``ayb_cov_mac`` block
     - WC
     - 114 to 124
     - +626
     - +1,667
     - +100
     - +98
   * - ``ayb_cov_mac`` block
     - BC
     - 61 to 66
     - +1,252
     - +1,737
     - +26
     - +35
   * - ``ayb_fp_add`` block
     - WC
     - 109 to 125
     - +802
     - +1,662
     - +77
     - +88
   * - ``ayb_fp_add`` block
     - BC
     - 48 to 54
     - +1,368
     - +1,738
     - +16
     - +28
   * - ``ayb_fp_cmsub`` from blocks
     - WC
     - 211 to 228
     - +493
     - +1,594
     - +62
     - +155
   * - ``ayb_fp_cmsub`` from blocks
     - BC
     - 136 to 148
     - +1,117
     - +1,568
     - +21
     - +176
   * - ``ayb_presteer`` ``NUM_ELEM=1``
     - WC
     - 163 to 174
     - +552
     - +1,632
     - +78
     - +86
   * - ``ayb_presteer`` ``NUM_ELEM=1``
     - BC
     - 92 to 98
     - +1,257
     - +1,723
     - +21
     - +26
   * - ``ayb_ingest_align``
     - WC
     - 159 to 172
     - +575
     - +1,640
     - +84
     - +90
   * - ``ayb_ingest_align``
     - BC
     - 91 to 98
     - +1,246
     - +1,731
     - +21
     - +28
   * - ``ayb_solver_pivot`` from blocks
     - WC
     - 336 to 357
     - +1,159
     - +1,651
     - +52
     - +94
   * - ``ayb_solver_pivot`` from blocks
     - BC
     - 202 to 216
     - +1,473
     - +1,738
     - +9
     - +29
   * - ``ayb_solver_lane`` ``TAG_W=13`` from blocks
     - WC
     - 308 to 325
     - +338
     - +1,549
     - +84
     - +86
   * - ``ayb_solver_lane`` ``TAG_W=13`` from blocks
     - BC
     - 186 to 198
     - +1,122
     - +1,558
     - +19
     - +24
   * - ``ayb_fp_from_fixed`` block
     - WC
     - 107 to 123
     - +1,064
     - +1,663
     - +73
     - +89
   * - ``ayb_fp_from_fixed`` block
     - BC
     - 55 to 62
     - +1,468
     - +1,746
     - +23
     - +26

Cells are those of the flow's synthesis. Modules with many ports for their
cells get a lower core utilization in ``syn/config.mk`` than the 40% default, so
that the die edge holds every pin: 15% for the register file and the weight bank,
25% for the covariance estimator, 13% for back substitution (10,468 ports),
8% for an adder tree level, whose widest
instance has 6,401 ports, and 15% for the solver's write unit, whose 8,856 pins
need a die edge of that length. The layouts ran with ``NUM_CORES`` of 2 to 6
on a 24 GB machine shared with other jobs. Detailed routing took 5.2 GB for the
combiner lane and 8.0 GB for the weight bank (about 2 hours each with two
threads), and more than 13 GB for the first adder tree level and 15.2 GB for
the write unit at 2% utilization, both killed there by the out-of-memory killer.
With two threads, it took 6.4 GB and 81 minutes for the ingest alignment line,
9.4 GB and 100 minutes for the pivot from its blocks, 7.3 GB and 25 minutes
for the first adder tree level at ``COUNT=32``, and 2.2, 1.7 and 1.4 GB and 8,
4 and 3 minutes for the multiplier, adder and converter blocks. The covariance estimator's run reached 20.6 GB with
four threads in its first pass. The lane from its
blocks took 16.3 GB and 2 hours 38 minutes with two threads.

Before the port delays took the reference pin, a port's 20 ps minimum delay
started at the ideal clock edge while the flops it loads saw the tree's whole
insertion delay, and modules whose flops are mostly loaded from ports ran out of
hold buffers. The first adder tree level at full size shows the change. All of
its 2,176 flops are loaded from input ports. With the reference pin its worst
hold slack after the tree was built was -119 ps, and the repair raised it to the
25 ps margin with 17,280 buffers and left +1,256 ps of setup slack, where the
earlier attempt stopped at -298 ps after 42,175 buffers. The hold that remains
comes from the uncertainty, the margin and the skew between each flop and the
reference flop. Global routing then left +1,015 ps of setup slack and no hold
violation, but detailed routing did not fit in memory, so the level has no
routed figures. The misses are in ``doc/known_issues.rst``.

A module over the cell limit can also be laid out from its sub-modules as hard
macros. ``make pnr PNR_TOP=<sub-module> PNR_BLOCK=1`` lays the sub-module out on the
platform's power grid for blocks and writes its abstract (LEF and a Liberty
model for each corner). ``make pnr PNR_TOP=<module> PNR_MACROS="<sub-module> ..."``
then takes those sub-modules as black boxes in synthesis and places their
abstracts as macros, and its timing sees them through the abstracts' Liberty
models. A block routes on M5 and below, so that the parent's grid can cross it
on M6. A block holds no other block, so a parent names the lowest modules even
below an intermediate one (the solver lane takes ``ayb_fp_mul`` and ``ayb_fp_add``,
not ``ayb_fp_cmsub``). A parent places the float blocks with a 5 um halo, because
with 2 um the macro placer left row channels too narrow to legalize. A parent's power grid comes from ``syn/pnr_pdn_blocks.tcl``,
which takes the platform's grid for blocks and also joins the RAM macros' M4
supply pins to the M5 stripes, because the platform joins macro pins on M5 only
and would leave the RAMs unpowered. The float multiplier and adder, the
covariance MAC and its window control pass as blocks, and the complex
multiply-subtract passes from its multiplier and adder blocks.
