#!/usr/bin/env python3
"""Check port logs of adaptive tests against the solver model and the LCMV reference."""

import argparse
import bisect
import copy
import os
import sys
import traceback

# One BLAS thread per check. The checks run in parallel, and idle OpenBLAS
# threads spinning on a loaded machine cost far more than the work they share.
# It also keeps the double-precision figures independent of the core count.
os.environ["OPENBLAS_NUM_THREADS"] = "1"

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ayb_model import cov, lcmv, scenario, solver  # noqa: E402
from ayb_model.stream import (RAM_CLEAR, WAITS_MAX, Ingest, LaneTable, StreamModel,  # noqa: E402
                              decode, first_after_reset, is_ram, is_shadow, parse_log, read_lag,
                              s16)

LATENCY = 18
ADAPT_LIMIT = 14400  # clocks from window end to weights live
# SOLVE_CYCLES of the interface specification by the beams taking part
SOLVE_CYCLES = {(0, 1): 13743, (0,): 13677, (1,): 13679, (): 13618}
# Write phase of a solve (Solve and result): it starts this many clocks after
# the window-end beat and gives each beam a slot, beam 0 first. The slot
# table then gives every SOLVE_CYCLES value above, which the checks compare.
WRITE_PHASE = 13613
PHASE_TAIL = 2  # the phase ends this many cycles after the last cycle of beam 1's slot
SINR_MARGIN_DB = 0.5
CNT_MASK = (1 << 48) - 1
HALF_RANGE = 1 << 47
SNAP_PERIOD = 64
WIN_SNAPS = 256
WIN_END_FROM = 2  # window-end beat to the first WIN_END_LO read of its index
READOUT_LAST = 403  # window-end beat to the last read-out cycle, where a deferred start may come
# A swap beat in cycle s is decided in s + 1, and a shadow write taken then still
# lands in the bank that goes live (Ownership of the shadow). Reads see the new
# roles from s + 2, and SHADOW_BUSY reads high from s + 2 to s + 8.
SWAP_DECIDE = 1
SHADOW_BUSY = (2, 8)
COPY_LENGTH = 256  # a copy that starts in cycle k takes effect in k + 256
# A beam's constraint RAM is busy with a copy from its first cycle up to the
# cycle in which the commit takes effect, 257 cycles (APB access).
COPY_BUSY = COPY_LENGTH + 1
COPY_FROM_START = 4  # copy start after the start beat of a configuration point
COPY_FROM_PHASE = 3  # and after the end of the write phase of the solve before
# Cycles from an event to the first read that shows its INT_STATUS bit
# (Interrupts). The solve bits count from the end of the write phase.
INT_FROM = {"SWAP": 3, "LATE": 3, "DISCARD": 3, "ARM_CANCEL": 3, "WINDOW_END": 3,
            "ABORT_DONE": 4, "COMMIT": 2, "SOLVE": 2, "WINDOW_LATE": 3}
STATUS_FROM = 1  # SOLVE_STATUS and SOLVE_CYCLES after the end of the write phase
ABORT_STATUS = (2, 3)  # registers and bits after an abort before the phase ends
AUTO_FROM = 3  # AUTO of a taking-part beam reads set from c + 3
# Settings of a solve, counted in clocks after its window-end beat. Accesses
# taken up to these cycles count for the window (Solve and result).
TAKE_PART = 1  # ADAPTIVE and SWAP_OFFSET
READOUT_START = 142  # LOADING
# ENGINE_STATUS: WINDOW from the start beat and SOLVE from the window-end beat
ENGINE_WINDOW_FROM = 2
ENGINE_SOLVE_FROM = 3

# Clocks from a port event to the first read that shows its status bit
# (Interrupts): a partial beat in cycle c, a saturating ingest sample of the
# beat in c and a saturating output sample of the beat on the beam ports in o.
MISMATCH_FROM = 2
ELEM_SAT_FROM = 5
OVERFLOW_FROM = 1

# Checks that fail on a listed known issue: reported, not counted as failures
KNOWN_ISSUES = set()

# Test name to adaptive scenario
TEST_CASES = {
    "adapt_sinr1": "adapt_i1",
    "adapt_sinr2": "adapt_i2",
    "adapt_sinr3": "adapt_i3",
    "adapt_time": "adapt_i3",
    "adapt_kseq": "adapt_i3",
    "adapt_commit_window": "adapt_i3",
    "adapt_commit_rules": "adapt_i3",
    "adapt_partial_update": "adapt_i3",
    "adapt_preset": "adapt_i2",
    "adapt_arm_cancel": "adapt_i2",
    "adapt_swap_last": "adapt_i2",
    "adapt_reconfig": "adapt_i3",
    "adapt_dead": "adapt_dead",
    "adapt_fallback_qw": "adapt_dead",
    "adapt_dead_first": "adapt_dead0",
    "adapt_dead_last": "adapt_dead15",
    "adapt_beam1_fault": "adapt_i2",
    "adapt_leave_fault": "adapt_i2",
    "adapt_abort_restart": "adapt_i1",
    "adapt_full": "adapt_full",
    "adapt_reset": "adapt_i1",
    "adapt_abort": "adapt_i1",
    "adapt_ttd_refuse": "adapt_i1",
    "adapt_meet_end": "adapt_i3",
    "adapt_meet_last": "adapt_i1",
    "adapt_meet_write": "adapt_i1",
    "adapt_meet_commit": "adapt_i3",
    "adapt_meet_engine": "adapt_i1",
    "adapt_meet_take": "adapt_i3",
    "adapt_meet_done": "adapt_i1",
    "adapt_meet_point": "adapt_i3",
    "adapt_meet_solve_end": "adapt_i3",
    "adapt_clear_alone": "adapt_i1",
    "adapt_clear_both": "adapt_i1",
    "adapt_clear_swap": "adapt_i1",
    "adapt_meet_done_both": "adapt_i3",
    "adapt_meet_abort_both": "adapt_i1",
    "adapt_meet_point_both": "adapt_i3",
    "adapt_pivot_last": "adapt_i1",
    "adapt_gap_clear": "adapt_i1",
    "adapt_gap_late": "adapt_i1",
    "adapt_gap_mismatch": "adapt_i2",
    "adapt_meet_control": "adapt_i1",
    "adapt_range_fault": "adapt_i1",
    "adapt_commit_bound": "adapt_i3",
    "adapt_commit_gap": "adapt_i3",
    "adapt_commit_point": "adapt_i3",
    "adapt_status_edges": "adapt_i3",
    "adapt_interval_behind": "adapt_i3",
    "adapt_status_change": "adapt_i2",
    "adapt_meet_solve_end_beam1": "adapt_i3",
    "adapt_meet_done_beam1": "adapt_i1",
    "adapt_meet_meta": "adapt_i1",
    "adapt_hold_sweep": "adapt_i3",
    "adapt_dependent": "adapt_i1",
    "adapt_low_power": "adapt_i1",
    "adapt_abort_commit": "adapt_i3",
}


def pivot_last(result):
    """a shared fault at pivot 63 and no earlier"""
    return result.shared_fault and result.nonfinite and result.pivot == 63


def range_fault(result):
    """a range fault of beam 0 alone, with beam 1 solved"""
    beams = result.beams
    return not result.shared_fault and beams[0] is not None and beams[1] is not None \
        and beams[0].cause == solver.CAUSE_RANGE and beams[1].cause == solver.CAUSE_NONE


def dependent_columns(result):
    """beam 0 alone falls back on its own, by a Gram pivot or the constraint check"""
    beam = result.beams[0]
    return not result.shared_fault and result.beams[1] is None and beam is not None \
        and beam.cause in (solver.CAUSE_GRAM_PIVOT, solver.CAUSE_CONSTRAINT)


def low_power(result):
    """beam 0 alone solved or refused by the constraint check, nothing else"""
    beam = result.beams[0]
    return not result.shared_fault and result.beams[1] is None and beam is not None \
        and beam.cause in (solver.CAUSE_NONE, solver.CAUSE_CONSTRAINT)


# Test name to the model result that its stimulus must reach in every solve
CORNERS = {"adapt_pivot_last": pivot_last, "adapt_range_fault": range_fault,
           "adapt_dependent": dependent_columns, "adapt_low_power": low_power}

REG = scenario.regmap()
BEAM_BASE = REG["AYB_REG_BEAM_BASE"]


def access_mask(strb):
    return sum(0xFF << (8 * n) for n in range(4) if strb >> n & 1)


def merge(old, data, strb):
    mask = access_mask(strb)
    return old & ~mask | data & mask


def s6(value):
    value &= 0x3F
    return value - 0x40 if value & 0x20 else value


def ttd_equal(words):
    first = words[0] & 0xF
    return all((word >> (4 * e)) & 0xF == first for word in words for e in range(8))


# CONFIGURATION AND BANKS


class Config:
    def __init__(self):
        self.k = 1
        self.scale = 0
        self.ttd = [0, 0]
        self.f = [0] * 4
        self.qw = [0] * 64  # the constraint RAMs are cleared after reset
        self.c = [0] * 256

    def copy(self):
        other = Config()
        other.k = self.k
        other.scale = self.scale
        other.ttd = list(self.ttd)
        other.f = list(self.f)
        other.qw = list(self.qw)
        other.c = list(self.c)
        return other

    def key(self):
        return (self.k, self.scale, tuple(self.ttd), tuple(self.f), tuple(self.qw),
                tuple(self.c[:64 * self.k]))

    def model(self):
        """solver.BeamConfig, or None while a word that the solve reads is unwritten."""
        used_c = self.c[:64 * self.k]
        if any(word is None for word in used_c) or any(word is None for word in self.qw):
            return None
        cols = []
        for k in range(4):
            col = []
            for i in range(64):
                word = self.c[64 * k + i] if k < self.k else 0
                col.append((s16(word), s16(word >> 16)) if word is not None else (0, 0))
            cols.append(col)
        return solver.BeamConfig(
            num_cons=self.k, c=cols, f=[(s16(w), s16(w >> 16)) for w in self.f],
            shift=self.scale >> 8 & 0x3F,
            quiescent=[(s16(w), s16(w >> 16)) for w in self.qw],
            quiescent_exp=s6(self.scale), ttd=self.ttd[0] & 0xF)


class Bank:
    def __init__(self):
        self.weights = [0] * 64  # {Q, I} words, None when unknown, a tuple when one of several
        self.exponent = 0
        self.shift = 0
        self.ttd = [0] * 16

    def known(self):
        return all(isinstance(w, int) for w in self.weights) and self.exponent is not None \
            and self.shift is not None and all(t is not None for t in self.ttd)

    def scale_word(self):
        if self.exponent is None or self.shift is None:
            return None
        return (self.shift & 0x3F) << 8 | (self.exponent & 0x3F)

    def ttd_word(self, high):
        values = self.ttd[8 * high:8 * high + 8]
        if any(t is None for t in values):
            return None
        return sum(t << (4 * e) for e, t in enumerate(values))

    def load(self, result):
        self.weights = [(re & 0xFFFF) | (im & 0xFFFF) << 16 for re, im in result.weights]
        self.exponent = result.exponent
        self.shift = result.shift
        self.ttd = [result.ttd] * 16

    def forget(self):
        self.weights = [None] * 64
        self.exponent = None
        self.shift = None
        self.ttd = [None] * 16


class BeamState:
    def __init__(self):
        self.enable = 0
        self.adaptive = 0
        self.pending = Config()
        self.committed = Config()
        self.commit_wait = None  # request cycle of a commit waiting for its point
        self.commits = []  # every accepted commit: request, taken and idle cycles
        self.arm_hi = 0
        self.armed = None
        self.banks = [Bank(), Bank()]
        self.live = 0
        self.auto = None  # automatic swap waiting: dict
        self.pendings = []  # automatic swaps from participation to swap or discard
        self.flips = []  # every expected swap
        # (cycle, shadow or None while the engine owns it, ADAPTIVE) after every change
        self.marks = [(None, Bank(), 0)]


# WINDOWS AND SOLVES


class Solve:
    def __init__(self, number, start_cycle, start_position):
        self.number = number
        self.start_cycle = start_cycle
        self.start_position = start_position
        self.end_cycle = None  # window-end beat on the ports
        self.end_position = None
        self.end_index = None
        self.snaps = 0
        self.config_cycle = None
        self.configs = None
        self.participants = None
        self.end_participants = None  # before any beam left during the solve
        self.loading = 0
        self.swap_offset = 0
        self.aborted = False
        self.abort_cycle = None  # abort after the end, before the write phase ended
        self.leaves = {}  # cycle of each clear of ADAPTIVE of a taking-part beam
        self.clears = {}  # first clear of ADAPTIVE of each taking-part beam, for the status
        self.before = {}  # shadow of each beam before the result was written
        self.slots = {}  # per beam: write cycle of each weight, of the scale, slot end
        self.phase_end = None
        self.wrote = False
        self.last_shadow = None  # cycle of the last shadow write of the solve
        self.done_cycle = None
        self.result = None
        self.holds = {}  # cycle -> beams whose engine hold the testbench forced high
        self.delay = 0  # cycles by which forced holds move the write phase
        self.held = []  # forced hold cycles inside the write phase
        self.hold_conflict = False  # a beam left or an abort came in a held write phase

    def schedule(self):
        """Shadow writes of the solve from the write phase table (Solve and result).

        A beam takes part in its slot when it was adaptive at the window end and
        its ADAPTIVE was not cleared before the slot starts. A clear in the slot
        keeps the weights written up to the clear and ends the slot two cycles
        later. The solve ends at its last write, at a clear of beam 1 between
        beam 0's last write and its own first, or with the phase if no beam wrote.

        A hold of beam b forced high in a cycle in which a write of beam b is on
        the port keeps that write back, and the whole phase waits one cycle. A
        forced hold in a cycle without a write of its beam moves nothing.
        """
        start = self.end_cycle + WRITE_PHASE
        last_write = None
        end = None
        for b in range(2):
            leave = self.leaves.get(b)
            part = b in self.end_participants and (leave is None or leave >= start)
            if part and (leave is None or leave >= start + 64):
                writes = [start + i for i in range(64)]
                scale = start + 64
                slot_end = start + 65
            elif part:
                writes = [start + i for i in range(leave - start + 1)]
                scale = None
                slot_end = leave + 2
            else:
                writes = []
                scale = None
                slot_end = start + 1
            self.slots[b] = {"start": start, "writes": writes, "scale": scale}
            if b == 1 and last_write is not None and 1 in self.end_participants and \
                    leave is not None and last_write < leave < start:
                end = leave
            if writes:
                last_write = scale if scale is not None else writes[-1]
            start = slot_end + 1
        self.phase_end = start - 1 + PHASE_TAIL
        self.wrote = last_write is not None
        self.last_shadow = last_write
        if end is None:
            end = last_write if last_write is not None else self.phase_end
        self.done_cycle = end
        self.apply_holds()

    def apply_holds(self):
        """Move the write schedule behind the forced holds, cycle by cycle.

        A clear of ADAPTIVE within a held phase is not modelled, so it marks
        the solve and the check fails.
        """
        start = self.end_cycle + WRITE_PHASE
        port = {}
        for b, slot in self.slots.items():
            for when in slot["writes"] + [slot["scale"]]:
                if when is not None:
                    port[when] = b
        moved = {}
        real = start
        for cycle in range(start, self.phase_end + 1):
            beam = port.get(cycle)
            while beam is not None and self.holds.get(real, 0) >> beam & 1:
                real += 1
            moved[cycle] = real
            real += 1
        self.delay = moved[self.phase_end] - self.phase_end
        self.held = sorted(c for c in self.holds if start <= c <= moved[self.phase_end])
        if not self.held:
            return
        if self.leaves:
            self.hold_conflict = True
        for slot in self.slots.values():
            slot["writes"] = [moved[when] for when in slot["writes"]]
            if slot["scale"] is not None:
                slot["scale"] = moved[slot["scale"]]
        self.done_cycle = moved.get(self.done_cycle, self.done_cycle)
        if self.last_shadow is not None:
            self.last_shadow = moved[self.last_shadow]
        self.phase_end = moved[self.phase_end]

    def last_write(self, b):
        """Cycle of beam b's last shadow write, None if it writes nothing."""
        slot = self.slots.get(b)
        if slot is None or not slot["writes"]:
            return None
        return slot["scale"] if slot["scale"] is not None else slot["writes"][-1]

    def word_cycles(self, b):
        """Write cycle of each weight and of the scale with the TTD, None if unwritten."""
        slot = self.slots[b]
        weights = slot["writes"] + [None] * (64 - len(slot["writes"]))
        return weights, slot["scale"]


class Checker:
    def __init__(self, log, scn):
        self.log = log
        self.lanes = LaneTable(log)
        self.scn = scn
        self.passed = 0
        self.failed = 0
        self.misses = []
        self.known = []
        self.figures = []
        self.wait_range = (1 << 30, 0)
        self.solve_cycles = self.find_solve_cycles()
        self.solves_all = []
        self.cycles_by_set = {}

    # RESULTS
    def check(self, ok, case):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            self.misses.append(case)

    def check_known(self, issue, ok, case):
        if ok or issue not in KNOWN_ISSUES:
            self.check(ok, case)
        else:
            self.known.append(f"{issue}: {case}")

    def figure(self, text):
        self.figures.append(text)

    def find_solve_cycles(self):
        self.cycle_reads = []
        for cycle in sorted(self.log.apb):
            access = self.log.apb[cycle]
            if not access["write"] and access["addr"] & 0xFFFC == REG["AYB_REG_SOLVE_CYCLES"] \
                    and access["rdata"]:
                self.cycle_reads.append((cycle, access["rdata"]))
        return self.cycle_reads[0][1] if self.cycle_reads else None

    # STATE
    def reset_state(self):
        self.cal = [0x4000] * 16
        self.align = [0] * 16
        self.counter = 0
        self.counter_hold = 0
        self.win_interval = 563
        self.swap_offset = 28800
        self.loading = 0
        self.run = 0
        self.run_due = False  # RUN set and no abort since
        self.single = False
        self.beams = [BeamState(), BeamState()]
        self.position = 0
        self.ingest = Ingest(self.lanes)
        self.beats = {}  # cycle -> (position, index)
        self.window = None
        self.next_start = None  # valid beats until the next window start
        self.since_start = 0  # valid beats since the last start beat
        self.start_request = False
        self.start_passed = False  # a valid beat passed over by a deferred start
        self.solves = []
        self.win_end_latch = 0
        self.status_expect = []  # finished solves
        self.int_events = []
        self.int_clears = []  # (cycle, mask)
        self.port_flags = PortFlags()
        self.aborts = []
        self.pending_reads = []
        self.ram_reads = []  # constraint RAM reads, checked with the epoch
        self.release = 0

    # ENGINE STATE
    def solve_in_flight(self, cycle):
        """A solve in flight for SINGLE: up to the cycle before it ends."""
        for solve in self.solves:
            if solve.end_cycle is None or solve.aborted:
                continue
            if solve.done_cycle is None or cycle < solve.done_cycle:
                return True
        return False

    def engine_idle(self, cycle):
        """The engine is idle for a commit (Beam configuration).

        RUN makes it busy up to an abort, a SINGLE only from the cycle after its
        start beat, and a solve up to its end, or up to the cycle after it when
        the solve made a shadow write.
        """
        if self.run_due or self.window is not None:
            return False
        for solve in self.solves:
            if solve.end_cycle is None or solve.aborted:
                continue
            if solve.done_cycle is None or cycle < solve.done_cycle + int(solve.wrote):
                return False
        return True

    # APB
    def apb_timing(self, cycle, access, release):
        """Cycle in which an access is taken, against the rules of APB access.

        A refused access and a register access are taken in their first access
        cycle, a shadow write within its hold and a constraint RAM write in the
        first cycle after the clear. A constraint RAM read also waits for the
        commit copies of its beam, which are known only at the end of the
        epoch, so it is checked there. The port opens in the second cycle out
        of reset, so an access whose first access cycle is the first one is
        taken no earlier than the second.
        """
        first = access["first"]
        waits = access["done"] - first
        kind, _, offset = decode(access["addr"])
        beam = kind == "beam"
        opened = max(first, release + 1)
        earliest = latest = opened
        if not access["err"] and beam and is_ram(offset):
            earliest = latest = max(opened, release + RAM_CLEAR)
            if not access["write"]:
                self.ram_reads.append((cycle, access, opened))
                self.figure_wait(waits)
                return
        elif not access["err"] and beam and is_shadow(offset) and access["write"] \
                and access["strb"]:
            latest = opened + WAITS_MAX["shadow"] - 1
        self.figure_wait(waits)
        self.check(earliest <= cycle <= latest,
                   f"{'write' if access['write'] else 'read'} 0x{access['addr']:04x} "
                   f"(first access cycle {first}, pslverr {access['err']}) taken in cycle "
                   f"{cycle} after {waits} wait states, expected in cycles {earliest} to {latest}")

    def check_ram_reads(self, epoch):
        """Constraint RAM reads, each taken in the first cycle in which its beam's
        RAM is neither in the clear after reset nor in a commit copy."""
        waits_seen = set()
        for cycle, access, opened in epoch["ram_reads"]:
            waits_seen.add(access["done"] - access["first"])
            b = (access["addr"] & 0xFFFC) // BEAM_BASE - 1
            copies = [c["start"] for c in epoch["beams"][b].commits if c["start"] is not None]
            expected = ram_read_taken(opened, epoch["release"] + RAM_CLEAR, copies)
            waits = access["done"] - access["first"]
            lag = read_lag(access["addr"])
            self.check(cycle == expected,
                       f"read 0x{access['addr']:04x} (first access cycle {access['first']}) "
                       f"completed after {waits} wait states, expected "
                       f"{expected + lag - access['first']} (taken in cycle {expected}; clear "
                       f"up to cycle {epoch['release'] + RAM_CLEAR - 1}, copies of beam {b} "
                       f"from cycles {[k for k in copies if k + COPY_BUSY > opened][:2]})")
        if waits_seen:
            self.figure(f"{len(epoch['ram_reads'])} constraint RAM reads with "
                        f"{sorted(waits_seen)[:6]}{' ...' if len(waits_seen) > 6 else ''} "
                        f"wait states")

    def figure_wait(self, waits):
        self.wait_range = (min(self.wait_range[0], waits), max(self.wait_range[1], waits))

    def apb(self, cycle, access):
        addr = access["addr"] & 0xFFFC
        if not access["write"]:
            self.read(cycle, addr, access)
            return
        data = access["wdata"]
        err = access["err"]
        if addr >= BEAM_BASE:
            self.beam_write(cycle, addr, data, access)
            return
        if err:
            return
        if addr == REG["AYB_REG_INT_STATUS"]:
            self.int_clears.append((cycle, data & access_mask(access["strb"])))
        if addr == REG["AYB_REG_ELEM_SAT"]:
            self.port_flags.elem_clears.append((cycle, data & access_mask(access["strb"])))
        if addr == REG["AYB_REG_ENGINE_CTRL"]:
            if data & 4 or (self.run and not data & 1):
                self.abort(cycle)
            # RUN written together with ABORT starts no window
            if data & 1 and not self.run and not data & 4:
                self.start_request = True
                self.run_due = True
            if data & 2 and not self.run and not data & 5 and self.window is None \
                    and not self.solve_in_flight(cycle):
                self.start_request = True
                self.single = True
            self.run = data & 1
        elif addr == REG["AYB_REG_COUNTER_HI"]:
            self.counter_hold = data & 0xFFFF
        elif addr == REG["AYB_REG_COUNTER_LO"] and access["strb"] == 0xF:
            self.counter = (self.counter_hold << 32 | data) & CNT_MASK
        elif addr == REG["AYB_REG_WIN_INTERVAL"]:
            interval = merge(self.win_interval, data, access["strb"]) & 0x3FF
            if self.next_start is not None:
                target = start_count(self.since_start, interval)
                if target != interval * SNAP_PERIOD:
                    self.figure(f"WIN_INTERVAL {interval} written in cycle {cycle}, "
                                f"{self.since_start} beats after the start beat: next start "
                                f"at beat {target}")
                self.next_start = target - self.since_start
            self.win_interval = interval
        elif addr == REG["AYB_REG_SWAP_OFFSET"]:
            self.swap_offset = merge(self.swap_offset, data, access["strb"]) & 0x7FFF
        elif addr == REG["AYB_REG_LOADING"]:
            self.loading = merge(self.loading, data, access["strb"])
        elif REG["AYB_REG_ELEM_BASE"] <= addr < REG["AYB_REG_ELEM_BASE"] + 16 * 8:
            element = (addr - REG["AYB_REG_ELEM_BASE"]) // 8
            if addr & 4:
                self.align[element] = data & 0x3F
            else:
                self.cal[element] = data

    def abort(self, cycle):
        self.event(REG["AYB_INT_ABORT_DONE"], cycle + INT_FROM["ABORT_DONE"])
        self.aborts.append(cycle)
        # A window cut before its end has no solve, and the configuration point
        # of the next window must not wait for it.
        if self.window is not None:
            self.window.aborted = True
        self.window = None
        self.next_start = None
        self.start_request = False
        self.start_passed = False
        self.single = False
        self.run_due = False
        for solve in self.solves:
            if solve.end_cycle is None or solve.aborted:
                continue
            if solve.held and solve.end_cycle + WRITE_PHASE <= cycle <= solve.phase_end:
                solve.hold_conflict = True
            if solve.done_cycle is None or cycle < solve.done_cycle:
                solve.aborted = True
                self.figure(f"solve {solve.number} aborted in cycle {cycle}")
                for b in solve.participants or []:
                    beam = self.beams[b]
                    if beam.adaptive and beam.auto is not None and beam.auto["solve"] is solve:
                        self.abort_shadow(b, solve, cycle)
                for beam in self.beams:
                    if beam.auto is not None and beam.auto["solve"] is solve:
                        beam.auto = None
            elif cycle < solve.phase_end and solve.abort_cycle is None:
                solve.abort_cycle = cycle
        for b, beam in enumerate(self.beams):
            if beam.auto is not None:
                beam.auto = None
            for pending in beam.pendings:
                close_pending(pending, cycle + 1)
            if beam.commit_wait is not None:
                self.take_commit(b, cycle, cycle + 2)
            elif beam.commits and beam.commits[-1]["point"] and \
                    beam.commits[-1]["start"] > cycle + 2:
                # a copy that a configuration point would start later
                beam.commits[-1]["start"] = cycle + 2

    def abort_shadow(self, b, solve, cycle):
        """Shadow of a beam whose solve is aborted in cycle, before its swap.

        A write that the schedule places in the abort cycle or earlier is made
        and none after it (Abort), so every word is either new or old.
        """
        beam = self.beams[b]
        bank = beam.banks[1 - beam.live]
        before = solve.before.get(b)
        if before is None:
            return
        weights, scale = solve.word_cycles(b)
        if scale is None or scale > cycle:
            bank.exponent = before.exponent
            bank.shift = before.shift
            bank.ttd = list(before.ttd)
        for i, when in enumerate(weights):
            if when is None or when > cycle:
                bank.weights[i] = before.weights[i]
        made = sum(w is not None and w <= cycle for w in weights)
        self.figure(f"beam {b} shadow after the abort in cycle {cycle}: {made} weights new, "
                    f"the rest old, scale and TTD "
                    f"{'new' if scale is not None and scale <= cycle else 'old'}")

    def event(self, bit, cycle, solve=None, commit=None):
        """A status event whose bit reads set from cycle on (Interrupts).

        The cycle of a solve's bits and of a commit's bit is taken from the
        solve or the commit when the log has been read, because a later abort
        can bring it forward.
        """
        self.int_events.append({"bit": bit, "from": cycle, "solve": solve, "commit": commit})

    def take_commit(self, b, cycle, start, point=False):
        """A commit taken in cycle whose copy starts in cycle start."""
        beam = self.beams[b]
        start = max(start, self.release + RAM_CLEAR)
        commit = beam.commits[-1] if beam.commits and beam.commits[-1]["taken"] is None \
            else None
        if commit is not None:
            commit["taken"] = cycle
            commit["start"] = start
            commit["point"] = point
            self.event(REG["AYB_INT_BEAM0_COMMIT"] + b, None, commit=commit)
        beam.committed = beam.pending.copy()
        beam.commit_wait = None

    def mark(self, b, cycle):
        beam = self.beams[b]
        shadow = None if beam.adaptive else copy.deepcopy(beam.banks[1 - beam.live])
        beam.marks.append((cycle, shadow, beam.adaptive))

    def clear_adaptive(self, b, cycle):
        """A clear of ADAPTIVE taken in cycle, before the beam turns manual.

        The engine write in the cycle of the clear is made and none after it.
        A result that was complete before the clear stays in the shadow, and a
        pending automatic swap is dropped in either case.
        """
        beam = self.beams[b]
        discard = beam.auto is not None
        beam.auto = None
        for pending in beam.pendings:
            close_pending(pending, cycle + 1)
        for solve in self.solves:
            if solve.end_participants and b in solve.end_participants:
                solve.clears.setdefault(b, cycle)
            if solve.aborted or not solve.participants or b not in solve.participants:
                continue
            if solve.done_cycle is not None and cycle > solve.done_cycle:
                continue
            last = solve.last_write(b)
            if last is None or cycle <= last:
                solve.leaves[b] = cycle
                solve.participants = [p for p in solve.participants if p != b]
                discard = True
                solve.schedule()
                self.leave_shadow(b, solve)
                other = self.beams[1 - b]
                if other.auto is not None and other.auto["solve"] is solve:
                    other.auto["ready"] = solve.last_write(1 - b)
        if discard:
            self.event(REG["AYB_INT_BEAM0_DISCARD"] + b, cycle + INT_FROM["DISCARD"])

    def leave_shadow(self, b, solve):
        """Shadow of a beam that left a solve: the words of its shortened slot
        are new and the others old."""
        beam = self.beams[b]
        bank = beam.banks[1 - beam.live]
        before = solve.before.get(b)
        if before is None:
            return
        weights, scale = solve.word_cycles(b)
        if scale is None:
            bank.exponent = before.exponent
            bank.shift = before.shift
            bank.ttd = list(before.ttd)
        for i, when in enumerate(weights):
            if when is None:
                bank.weights[i] = before.weights[i]

    def beam_write(self, cycle, addr, data, access):
        b = addr // BEAM_BASE - 1
        offset = addr % BEAM_BASE
        beam = self.beams[b]
        err = access["err"]
        full = access["strb"] == 0xF
        cfg_offsets = (REG["AYB_BEAM_CFG_K"], REG["AYB_BEAM_CFG_SCALE"], REG["AYB_BEAM_CFG_TTD_LO"],
                       REG["AYB_BEAM_CFG_TTD_HI"])
        is_cfg = offset in cfg_offsets or offset >= REG["AYB_BEAM_CFG_QW"] or \
            REG["AYB_BEAM_CFG_F"] <= offset < REG["AYB_BEAM_CFG_F"] + 16

        if offset == REG["AYB_BEAM_CTRL"]:
            if err:
                return
            adaptive = data >> 1 & 1
            if adaptive and not beam.adaptive:
                self.check(ttd_equal(beam.committed.ttd),
                           f"cycle {cycle}: beam {b} made adaptive with unequal committed TTD")
                if beam.armed is not None:
                    self.event(REG["AYB_INT_BEAM0_ARM_CANCEL"] + b,
                               cycle + INT_FROM["ARM_CANCEL"])
                beam.armed = None
            if not adaptive and beam.adaptive:
                self.clear_adaptive(b, cycle)
            changed = adaptive != beam.adaptive
            beam.enable = data & 1
            beam.adaptive = adaptive
            if changed:
                self.mark(b, cycle)
            return
        if offset == REG["AYB_BEAM_ARM_HI"]:
            if not err:
                beam.arm_hi = data & 0xFFFF
            return
        if offset == REG["AYB_BEAM_ARM_LO"]:
            if full:
                self.check(err == int(bool(beam.adaptive)),
                           f"cycle {cycle}: arm of beam {b} (adaptive {beam.adaptive}) "
                           f"pslverr {err}")
            if not err and full:
                beam.armed = (beam.arm_hi << 32 | data) & CNT_MASK
            return
        shadow = offset in (REG["AYB_BEAM_SHADOW_SCALE"], REG["AYB_BEAM_SHADOW_TTD_LO"],
                            REG["AYB_BEAM_SHADOW_TTD_HI"]) or \
            REG["AYB_BEAM_SHADOW_W"] <= offset < REG["AYB_BEAM_LIVE_W"]
        if shadow:
            if access["strb"]:
                self.check(err == int(bool(beam.adaptive)),
                           f"cycle {cycle}: shadow write 0x{addr:04x} of beam {b} "
                           f"(adaptive {beam.adaptive}) pslverr {err}")
            if err or not access["strb"]:
                return
            banks = [beam.banks[1 - beam.live]]
            if beam.flips and beam.flips[-1]["cycle"] + SWAP_DECIDE == cycle:
                banks = [beam.banks[beam.live], beam.flips[-1]["content"]]
            for bank in banks:
                if not full:
                    bank.forget()
                elif offset == REG["AYB_BEAM_SHADOW_SCALE"]:
                    bank.exponent = s6(data)
                    bank.shift = data >> 8 & 0x3F
                elif offset in (REG["AYB_BEAM_SHADOW_TTD_LO"], REG["AYB_BEAM_SHADOW_TTD_HI"]):
                    high = 8 if offset == REG["AYB_BEAM_SHADOW_TTD_HI"] else 0
                    for e in range(8):
                        bank.ttd[high + e] = data >> (4 * e) & 0xF
                else:
                    bank.weights[(offset - REG["AYB_BEAM_SHADOW_W"]) // 4] = data
            self.mark(b, cycle)
            return
        if offset == REG["AYB_BEAM_CFG_COMMIT"]:
            privileged = access["prot"] & 1
            if full and privileged and not data & 1:
                self.check(err == 0, f"cycle {cycle}: write of 0 to CFG_COMMIT of beam {b} "
                           f"pslverr {err}")
            if not (full and privileged and data & 1):
                return
            # A commit while COMMIT_BUSY is refused, and the earlier one keeps its copy.
            busy = bool(beam.commits) and commit_busy_rule(beam.commits[-1], cycle)
            refuse = commit_refused(ttd_equal(beam.pending.ttd), beam.commits, cycle)
            self.check(err == int(refuse),
                       f"cycle {cycle}: commit of beam {b} (pending TTD equal "
                       f"{ttd_equal(beam.pending.ttd)}, COMMIT_BUSY {int(busy)}) pslverr {err}")
            if err:
                return
            beam.commits.append({"request": cycle, "taken": None, "start": None, "point": False,
                                 "wait": not self.engine_idle(cycle),
                                 "unstarted": self.start_request and self.single,
                                 "reads": []})
            if self.engine_idle(cycle):
                self.take_commit(b, cycle, cycle + 1)
            else:
                beam.commit_wait = cycle
            return
        if not is_cfg:
            return
        if access["strb"] and beam.commits:
            if commit_busy_rule(beam.commits[-1], cycle):
                self.check(err == 1, f"cycle {cycle}: pending write 0x{addr:04x} of beam {b} "
                           f"while COMMIT_BUSY accepted")
        if err or not access["strb"]:
            return
        if beam.commit_wait is not None:
            # refused by the rule above, already reported
            return
        cfg = beam.pending
        if offset == REG["AYB_BEAM_CFG_K"]:
            cfg.k = data & 7
        elif offset == REG["AYB_BEAM_CFG_SCALE"]:
            cfg.scale = data & 0x3F3F
        elif offset in (REG["AYB_BEAM_CFG_TTD_LO"], REG["AYB_BEAM_CFG_TTD_HI"]):
            cfg.ttd[offset == REG["AYB_BEAM_CFG_TTD_HI"]] = data
        elif REG["AYB_BEAM_CFG_F"] <= offset < REG["AYB_BEAM_CFG_F"] + 16:
            cfg.f[(offset - REG["AYB_BEAM_CFG_F"]) // 4] = data
        elif REG["AYB_BEAM_CFG_QW"] <= offset < REG["AYB_BEAM_CFG_C"]:
            cfg.qw[(offset - REG["AYB_BEAM_CFG_QW"]) // 4] = data
        elif offset >= REG["AYB_BEAM_CFG_C"]:
            cfg.c[(offset - REG["AYB_BEAM_CFG_C"]) // 4] = data

    # READS
    def read(self, cycle, addr, access):
        self.pending_reads.append((cycle, addr, access))

    # LANES
    def take_beat(self, cycle, data):
        position = self.position
        saturated, _ = self.ingest.take(cycle, self.cal, self.align)
        self.port_flags.beat(cycle, saturated)
        index = self.counter
        self.beats[cycle] = (position, index)

        # manual swaps
        for b, beam in enumerate(self.beams):
            if beam.armed is not None and not beam.adaptive:
                for lane in range(2):
                    sample = (index + lane) & CNT_MASK
                    if (sample - beam.armed) & CNT_MASK < HALF_RANGE:
                        self.flip(b, cycle, position + lane, "manual",
                                  late=sample != beam.armed)
                        beam.armed = None
                        break

        # automatic swaps
        for b, beam in enumerate(self.beams):
            if beam.auto is not None:
                self.auto_swap(b, cycle, position)

        # windows
        self.window_beat(cycle, position, index)
        self.position += 2
        self.counter = (self.counter + 2) & CNT_MASK

    def auto_swap(self, b, cycle, position):
        """Compare an automatic swap with the beat that the specification gives.

        The swap is on time at the target position if the beam's last shadow write
        is in or before the cycle of the target's beat. Otherwise it is late, at
        lane 0 of the first valid beat in the cycle of that write or later.
        """
        beam = self.beams[b]
        auto = beam.auto
        solve = auto["solve"]
        target = auto["position"]
        ready = auto["ready"]
        expected = max(target, position) if cycle >= ready and target <= position + 1 else None
        out = self.log.outs[b].get(cycle + LATENCY)
        seen = None
        if out is not None:
            for lane in range(2):
                if (out[1] >> (2 * lane + 1) & 1) != beam.live:
                    seen = position + lane
                    break
        if expected is None and seen is None:
            return
        where = (f"beam {b} solve {solve.number}: window end in cycle {solve.end_cycle}, "
                 f"target position {target}, last shadow write in cycle {ready}")
        if expected is None:
            self.check(False, f"{where}, swap seen at position {seen} in the beat of cycle {cycle}"
                       f" before the specified point")
        elif seen is None:
            self.check(False, f"{where}, no swap seen at position {expected} in the beat of "
                       f"cycle {cycle}")
        else:
            self.check(seen == expected, f"{where}, swap seen at position {seen} in the beat of "
                       f"cycle {cycle}, expected position {expected}")
        point = seen if seen is not None else expected
        self.flip(b, cycle, point, "auto", solve=solve, late=point != target)
        if "pending" in auto:
            close_pending(auto["pending"], cycle + SWAP_DECIDE)
        beam.auto = None

    def flip(self, b, cycle, position, kind, solve=None, late=False):
        beam = self.beams[b]
        beam.live ^= 1
        beam.flips.append({"cycle": cycle, "position": position, "kind": kind, "solve": solve,
                           "late": late, "bank": beam.live,
                           "content": copy.deepcopy(beam.banks[beam.live])})
        self.mark(b, cycle)
        self.event(REG["AYB_INT_BEAM0_SWAP"] + b, cycle + INT_FROM["SWAP"])
        if late:
            self.event(REG["AYB_INT_BEAM0_LATE"] + b, cycle + INT_FROM["LATE"])
        if solve is not None:
            self.figure(f"beam {b} swap of solve {solve.number} at position {position}, "
                        f"{cycle - solve.end_cycle} clocks after the window end"
                        f"{' (late)' if late else ''}")
            if late:
                self.check(cycle - solve.end_cycle <= ADAPT_LIMIT,
                           f"beam {b} solve {solve.number}: weights live {cycle - solve.end_cycle}"
                           f" clocks after the window end, limit {ADAPT_LIMIT}")

    def window_beat(self, cycle, position, index):
        if self.start_request and self.readout_busy(cycle):
            self.start_passed = True
        elif self.start_request:
            if self.start_passed:
                self.event(REG["AYB_INT_WINDOW_LATE"], cycle + INT_FROM["WINDOW_LATE"])
                self.figure(f"window start deferred to the beat in cycle {cycle}")
            self.start_window(cycle, position)
        elif self.next_start is not None:
            self.next_start -= 1
            self.since_start += 1
            if self.next_start == 0:
                self.start_window(cycle, position)
        window = self.window
        if window is None:
            return
        offset = (position - window.start_position) // 2
        if offset % SNAP_PERIOD == 0:
            window.snaps += 1
        if window.snaps == WIN_SNAPS and offset % SNAP_PERIOD == 0:
            window.end_cycle = cycle
            window.end_position = position
            window.end_index = index
            window.participants = None
            self.event(REG["AYB_INT_WINDOW_END"], cycle + INT_FROM["WINDOW_END"])
            self.window = None
            if self.single:
                self.single = False
                self.next_start = None

    def readout_busy(self, cycle):
        """A window or its read-out is in flight, so no window starts in cycle
        (Windows and snapshots). An abort stops both."""
        if self.window is not None:
            return True
        ends = [s.end_cycle for s in self.solves if not s.aborted and s.end_cycle is not None]
        return not readout_over(cycle, ends)

    def start_window(self, cycle, position):
        solve = Solve(len(self.solves_all), cycle, position)
        solve.holds = self.log.holds
        self.start_passed = False
        self.solves.append(solve)
        self.solves_all.append(solve)
        self.window = solve
        self.start_request = False
        # the configuration point of a window start is its start beat
        if all(s.aborted or s.done_cycle is not None and s.done_cycle <= cycle
               for s in self.solves if s is not solve):
            self.config_point(solve, cycle)
        self.since_start = 0
        if self.run and not self.single:
            self.next_start = self.win_interval * SNAP_PERIOD
        else:
            self.next_start = None

    # CYCLE EVENTS
    def cycle_events(self, cycle):
        for b, beam in enumerate(self.beams):
            if beam.commit_wait is not None and self.engine_idle(cycle):
                self.take_commit(b, cycle, cycle + 1)
        for solve in self.solves:
            if solve.aborted:
                continue
            # configuration point
            if solve.configs is None:
                prev_done = all(s.done_cycle is not None and s.done_cycle <= cycle or s.aborted
                                for s in self.solves if s is not solve and s.number < solve.number)
                if solve.start_cycle <= cycle and prev_done:
                    self.config_point(solve, cycle)
            # participation and swap offset
            if solve.end_cycle is not None and solve.participants is None and \
                    cycle == solve.end_cycle + TAKE_PART:
                solve.participants = [b for b in range(2) if self.beams[b].adaptive]
                solve.end_participants = tuple(solve.participants)
                for b in solve.participants:
                    self.beams[b].pendings.append({"from": solve.end_cycle + AUTO_FROM,
                                                   "auto": None, "to": None})
                solve.swap_offset = self.swap_offset
                solve.schedule()
                self.figure_holds(solve)
            # loading at the read-out start
            if solve.end_cycle is not None and solve.result is None and \
                    cycle == solve.end_cycle + READOUT_START:
                solve.loading = self.loading
                self.compute_solve(solve)
            # last result written
            if solve.done_cycle == cycle and solve.result not in (None, "unknown"):
                self.finish_solve(solve, cycle)

    def figure_holds(self, solve):
        if not solve.held:
            return
        runs = []
        for when in solve.held:
            if runs and when == runs[-1][1] + 1 and solve.holds[when] == runs[-1][2]:
                runs[-1][1] = when
            else:
                runs.append([when, when, solve.holds[when]])
        spans = ", ".join(f"beams 0b{mask:02b} in c + {first - solve.end_cycle} to "
                          f"c + {last - solve.end_cycle}" for first, last, mask in runs)
        self.figure(f"solve {solve.number}: hold forced for {spans}, write phase moved by "
                    f"{solve.delay} cycles, last write in c + {solve.done_cycle - solve.end_cycle}")

    def config_point(self, solve, cycle):
        """A waiting commit starts its copy four cycles after the start beat, or
        three after the write phase of the solve before ends if that is later."""
        start = solve.start_cycle + COPY_FROM_START
        before = [s for s in self.solves if s.number < solve.number and not s.aborted]
        if before and before[-1].phase_end is not None and \
                before[-1].phase_end > solve.start_cycle:
            start = before[-1].phase_end + COPY_FROM_PHASE
        for b, beam in enumerate(self.beams):
            if beam.commit_wait is not None:
                self.take_commit(b, cycle, start, point=True)
        solve.config_cycle = cycle
        solve.configs = [beam.committed.copy() for beam in self.beams]

    def compute_solve(self, solve):
        """Result of every beam that took part at the window end.

        A beam that has left since then gets no bank and no swap. The status
        reports its cause only if it left in or after the cycle in which the
        status is taken (see reported_beams).
        """
        models = [cfg.model() for cfg in solve.configs]
        parts = [b in solve.end_participants for b in range(2)]
        if any(parts[b] and models[b] is None for b in range(2)):
            self.check(False, f"solve {solve.number}: committed configuration of a taking-part "
                       f"beam has unwritten RAM words, no expected result")
            solve.result = "unknown"
            return
        for b in range(2):
            if models[b] is None:
                models[b] = solver.BeamConfig(1, [[(0, 0)] * 64] * 4, [(0, 0)] * 4, 0,
                                              [(0, 0)] * 64, 0, 0)
        r_re, r_im = self.window_sums(solve)
        solve.sums = (r_re, r_im)
        solve.models = models
        solve.result = solver.solve(r_re, r_im, solve.loading, models, parts)
        for b in solve.participants:
            beam = self.beams[b]
            solve.before[b] = copy.deepcopy(beam.banks[1 - beam.live])
            beam.banks[1 - beam.live].load(solve.result.beams[b])
            target = solve.end_position + solve.swap_offset
            beam.auto = {"solve": solve, "position": target, "ready": solve.last_write(b)}
            opened = [p for p in beam.pendings if p["auto"] is None and p["to"] is None]
            if opened:
                opened[-1]["auto"] = beam.auto
                beam.auto["pending"] = opened[-1]

    def finish_solve(self, solve, cycle):
        self.event(REG["AYB_INT_SOLVE_DONE"], None, solve=solve)
        self.status_expect.append(solve)
        if solve.result.shared_fault:
            self.event(REG["AYB_INT_SOLVE_FAULT"], None, solve=solve)
        for b, beam_result in enumerate(solve.result.beams):
            if beam_result is not None and beam_result.fault and \
                    beam_result.cause != solver.CAUSE_SHARED:
                self.event(REG["AYB_INT_BEAM0_FAULT"] + b, None, solve=solve)

    def window_sums(self, solve):
        x_re, x_im = self.ingest.aligned()
        return cov.window_covariance(x_re, x_im, solve.start_position)

    # RUN
    def run_log(self):
        log = self.log
        for message in log.errors:
            self.check(False, f"testbench: {message}")
        if log.end is None:
            return
        in_reset = StreamModel(log).reset_cycles()
        first_after_reset(log, in_reset)
        self.reset_state()
        was_reset = True
        release = 0
        epochs = []
        for cycle in range(log.end + 1):
            if in_reset[cycle]:
                if not was_reset:
                    epochs.append(self.close_epoch(cut=True))
                    self.reset_state()
                was_reset = True
                continue
            if was_reset:
                release = cycle
                self.release = cycle
            was_reset = False
            if cycle in log.taken:
                self.apb_timing(cycle, log.taken[cycle], release)
                self.apb(cycle, log.taken[cycle])
            self.cycle_events(cycle)
            if cycle in log.lanes and 0 < log.lanes[cycle][0] < 0xFFFF:
                self.port_flags.partial(cycle)
            if cycle in log.lanes and log.lanes[cycle][0] == 0xFFFF:
                self.take_beat(cycle, log.lanes[cycle][1])
        epochs.append(self.close_epoch())
        for epoch in epochs:
            self.check_epoch(epoch)

    def close_epoch(self, cut=False):
        return {
            "cut": cut,
            "beams": self.beams,
            "beats": self.beats,
            "solves": self.solves,
            "reads": self.pending_reads,
            "ram_reads": self.ram_reads,
            "release": self.release,
            "status": self.status_expect,
            "x": self.ingest.aligned(),
            "int_events": self.int_events,
            "int_clears": self.int_clears,
            "port_flags": self.port_flags,
            "aborts": self.aborts,
        }

    # CHECKS
    def check_epoch(self, epoch):
        for solve in epoch["solves"]:
            self.check_solve(solve, epoch)
        for b in range(2):
            self.check_outputs(b, epoch)
        self.check_reads(epoch)
        self.check_ram_reads(epoch)
        for b, beam in enumerate(epoch["beams"]):
            for commit in beam.commits:
                if commit["unstarted"]:
                    self.figure_unstarted(b, commit)

    def figure_unstarted(self, b, commit):
        """COMMIT_BUSY as read after a commit taken while a SINGLE waited."""
        request = commit["request"]
        reads = commit["reads"]
        busy = [cycle - request for cycle, value in reads if value]
        clear = [cycle - request for cycle, value in reads if not value]
        self.figure(f"beam {b} commit in cycle {request} while a SINGLE waited for its start "
                    f"beat, copy from cycle {commit['start']}: COMMIT_BUSY read set up to "
                    f"{max(busy) if busy else None} and clear from "
                    f"{min(clear) if clear else None} cycles after the request, "
                    f"{len(reads)} reads")

    def check_solve(self, solve, epoch):
        if solve.end_cycle is None:
            self.figure(f"solve {solve.number}: window from position {solve.start_position} "
                        f"did not end")
            return
        if solve.held:
            self.check(not solve.hold_conflict, f"solve {solve.number}: a forced hold in a "
                       f"write phase that an abort or a clear of ADAPTIVE cuts is not modelled")
        if solve.aborted:
            return
        if solve.result is None and epoch["cut"]:
            self.figure(f"solve {solve.number}: cut by a reset before its read-out")
            return
        if solve.result is None or solve.result == "unknown":
            self.check(solve.result is not None,
                       f"solve {solve.number}: window ended but the run stopped before its result")
            return
        result = solve.result
        causes = [r.cause if r else None for r in result.beams]
        corner = CORNERS.get(self.log.test)
        if corner is not None:
            self.check(corner(result), f"solve {solve.number}: the stimulus misses its corner "
                       f"({corner.__doc__})")
        x_re, x_im = epoch["x"]
        span = slice(max(0, solve.start_position - 3), solve.end_position + 1)
        clipped = scenario.saturated_fraction(x_re[:, span], x_im[:, span])
        if self.scn is not None and self.scn.full_scale:
            self.check(clipped > 0.01, f"solve {solve.number}: only {100 * clipped:.2f}% of the "
                       f"window's samples at full scale")
        self.figure(f"solve {solve.number}: window {solve.start_position}..{solve.end_position}, "
                    f"taking part {solve.participants}, shared fault {result.shared_fault} "
                    f"pivot {result.pivot}, causes {causes}, {100 * clipped:.1f}% of samples "
                    f"at full scale")
        if self.scn is None:
            return
        r_re, r_im = solve.sums
        r_loaded = lcmv.loaded_matrix(r_re, r_im, solve.loading)
        for b in solve.participants:
            beam_result = result.beams[b]
            cfg = solve.models[b]
            c = np.array([[complex(*cfg.c[k][i]) for k in range(cfg.num_cons)] for i in range(64)])
            c = c / 2**15
            f = np.array([complex(*cfg.f[k]) for k in range(cfg.num_cons)]) / 2**14
            w_ref = lcmv.weights(r_loaded, c, f)
            if beam_result.fault:
                self.figure(f"solve {solve.number} beam {b}: falls back (cause "
                            f"{beam_result.cause}); double-precision factor "
                            f"{'fails' if w_ref is None else 'exists'}")
                if beam_result.cause == solver.CAUSE_CONSTRAINT:
                    self.check_refused(solve, b, c, f, beam_result)
                continue
            self.check(w_ref is not None, f"solve {solve.number} beam {b}: the model solved "
                       f"but the double-precision Cholesky failed")
            if w_ref is None:
                continue
            w_hw = np.array(solver.real_weights(beam_result))
            errors = lcmv.constraint_errors(c, f, w_hw)
            tol = lcmv.constraint_tolerance(beam_result.exponent)
            self.check(bool(np.all(errors <= tol)),
                       f"solve {solve.number} beam {b}: constraint residuals "
                       f"{[f'{e:.3g}' for e in errors]} over 2^(E-8) = {tol:.3g}")
            setup = self.beam_setup(b, cfg)
            if setup is None:
                continue
            ttd = [beam_result.ttd] * 16
            r_s, r_in = scenario.model_covariances(self.scn, setup, ttd)
            sinr_hw = lcmv.sinr(w_hw, r_s, r_in)
            sinr_ref = lcmv.sinr(w_ref, r_s, r_in)
            self.figure(f"solve {solve.number} beam {b}: SINR {sinr_hw:.2f} dB, "
                        f"double precision {sinr_ref:.2f} dB, E {beam_result.exponent}")
            self.check(abs(sinr_hw - sinr_ref) <= SINR_MARGIN_DB,
                       f"solve {solve.number} beam {b}: SINR {sinr_hw:.2f} dB against "
                       f"{sinr_ref:.2f} dB in double precision")

    def check_refused(self, solve, b, c, f, beam_result):
        """A cause 5 fallback must come from a 16-bit result that misses the tolerance.

        The residuals are recomputed in double precision. Every product and
        partial sum of c^H w is an integer below 2^53 times one power of two and
        so exact, and only the subtraction of f and the magnitude are rounded.
        """
        weights, exponent = beam_result.solved
        w_refused = np.array([complex(re, im) for re, im in weights]) * 2.0**(exponent - 15)
        errors = lcmv.constraint_errors(c, f, w_refused)
        tol = lcmv.constraint_tolerance(exponent)
        self.figure(f"solve {solve.number} beam {b}: refused result with E {exponent}, "
                    f"residuals {[f'{e:.3g}' for e in errors]} against 2^(E-8) = {tol:.3g}")
        self.check(bool(np.any(errors > tol)), f"solve {solve.number} beam {b}: cause 5 from the "
                   f"model, but the refused result meets every constraint in double precision")

    def beam_setup(self, b, cfg):
        """Scenario setup whose constraints equal the committed ones."""
        for setups in self.scn.configs.values():
            for setup in setups:
                c_int, f_int = scenario.constraint_set(setup)
                if c_int.shape[1] != cfg.num_cons:
                    continue
                same = all(complex(*cfg.c[k][i]) == c_int[i, k] for k in range(cfg.num_cons)
                           for i in range(64))
                if same:
                    return setup
        self.figure(f"beam {b}: committed constraints match no scenario setup, SINR not evaluated")
        return None

    def check_outputs(self, b, epoch):
        beam = epoch["beams"][b]
        beats = epoch["beats"]
        x_re, x_im = epoch["x"]
        outs = sorted((c, v) for c, v in self.log.outs[b].items()
                      if c - LATENCY in beats)
        if not outs:
            return
        # bank tag of every sample from the expected swaps, bank 0 first
        flip_at = sorted(((f["position"], f) for f in beam.flips), key=lambda item: item[0])
        flip_positions = [fpos for fpos, _ in flip_at]
        known = [flip["content"].known() for _, flip in flip_at]
        compared = 0
        mismatches = 0
        segments = {}
        for out_cycle, (tdata, tuser) in outs:
            position, _ = beats[out_cycle - LATENCY]
            for lane in range(2):
                p = position + lane
                bank = 0
                content = None
                last = bisect.bisect_right(flip_positions, p) - 1
                if last >= 0:
                    bank = flip_at[last][1]["bank"]
                    content = flip_at[last][1]["content"]
                seen_bank = tuser >> (2 * lane + 1) & 1
                if seen_bank != bank:
                    mismatches += 1
                    if mismatches <= 3:
                        self.check(False, f"beam {b} position {p} (output cycle {out_cycle}): "
                                   f"bank {seen_bank}, expected {bank}")
                    continue
                if content is not None and known[last]:
                    segments.setdefault(id(content), (content, []))[1].append(
                        (p, lane, out_cycle, tdata, tuser))
        for content, samples in segments.values():
            positions = np.array([s[0] for s in samples], dtype=np.int64)
            y_re, y_im, sat = combine(x_re, x_im, positions, content)
            for n, (p, lane, out_cycle, tdata, tuser) in enumerate(samples):
                word = tdata >> (32 * lane)
                ok = s16(word) == y_re[n] and s16(word >> 16) == y_im[n] and \
                    (tuser >> (2 * lane) & 1) == sat[n]
                compared += 1
                if not ok:
                    mismatches += 1
                    if mismatches <= 3:
                        self.check(False, f"beam {b} position {p} (output cycle {out_cycle}): "
                                   f"({s16(word)}, {s16(word >> 16)}), expected "
                                   f"({y_re[n]}, {y_im[n]}) from the solved bank")
        self.check(mismatches == 0, f"beam {b}: {mismatches} output samples differ "
                   f"({compared} compared with solved banks)")
        self.figure(f"beam {b}: {compared} output samples compared against solved banks")

    def check_reads(self, epoch):
        status = epoch["status"]
        solves = [s for s in epoch["solves"] if s.end_cycle is not None]
        win_end_high = 0  # bits 47:32 latched by a WIN_END_LO read
        for cycle, addr, access in epoch["reads"]:
            seen = access["rdata"]
            if addr == REG["AYB_REG_SOLVE_STATUS"]:
                done = [s for s in status if status_from(s) <= cycle]
                expected = status_word(done[-1]) if done else 0
                self.check(seen == expected, f"SOLVE_STATUS read in cycle {cycle}: "
                           f"0x{seen:08x}, expected 0x{expected:08x}")
            elif addr == REG["AYB_REG_SOLVE_CYCLES"]:
                finished = [s for s in solves if s.phase_end is not None and not s.aborted]
                done = [s for s in finished if status_from(s) <= cycle]
                self.check_solve_cycles(cycle, seen, done[-1] if done else None)
            elif addr == REG["AYB_REG_WIN_END_LO"]:
                index = win_end_index([(s.end_cycle, s.end_index) for s in solves], cycle)
                win_end_high = index >> 32
                self.check(seen == index & 0xFFFFFFFF, f"WIN_END_LO read in cycle {cycle}: "
                           f"0x{seen:08x}, expected 0x{index & 0xFFFFFFFF:08x}")
            elif addr == REG["AYB_REG_WIN_END_HI"]:
                self.check(seen == win_end_high, f"WIN_END_HI read in cycle {cycle}: "
                           f"0x{seen:08x}, expected 0x{win_end_high:04x} from the last WIN_END_LO "
                           f"read")
            elif addr == REG["AYB_REG_ENGINE_STATUS"]:
                expected = engine_status(epoch["solves"], epoch["aborts"], cycle)
                self.check(seen == expected, f"ENGINE_STATUS read in cycle {cycle}: 0x{seen:x}, "
                           f"expected 0x{expected:x}")
            elif addr == REG["AYB_REG_INT_STATUS"]:
                self.check_int_status(cycle, seen, epoch)
                self.check_port_bits(cycle, seen, epoch)
                self.check_quiet_faults(cycle, seen, epoch)
            elif addr == REG["AYB_REG_ELEM_SAT"]:
                self.check_elem_sat(cycle, seen, epoch)
            elif addr >= BEAM_BASE:
                self.check_beam_read(cycle, addr, seen, epoch)

    # PORT STATUS BITS
    def port_events(self, epoch):
        """Add each beam's output saturations to the epoch's port flags, once.

        The sat flag of every output sample comes from the bank that the swaps
        give its position, as in check_outputs. Bank 0 holds zeros until the
        first swap. A sample whose bank is not known, or whose seen bank differs,
        gives an event of either value.
        """
        flags = epoch["port_flags"]
        if flags.ready:
            return flags
        flags.ready = True
        beats = epoch["beats"]
        x_re, x_im = epoch["x"]
        for b in range(2):
            beam = epoch["beams"][b]
            flip_at = sorted(((f["position"], f) for f in beam.flips), key=lambda item: item[0])
            flip_positions = [fpos for fpos, _ in flip_at]
            reset_bank = Bank()
            groups = {}
            for out_cycle, (_, tuser) in self.log.outs[b].items():
                if out_cycle - LATENCY not in beats:
                    continue
                position, _ = beats[out_cycle - LATENCY]
                for lane in range(2):
                    last = bisect.bisect_right(flip_positions, position + lane) - 1
                    bank, content = (flip_at[last][1]["bank"], flip_at[last][1]["content"]) \
                        if last >= 0 else (0, reset_bank)
                    if (tuser >> (2 * lane + 1) & 1) != bank or not content.known():
                        flags.overflow(b, out_cycle, None)
                        continue
                    groups.setdefault(id(content), (content, []))[1].append(
                        (position + lane, out_cycle))
            for content, samples in groups.values():
                positions = np.array([p for p, _ in samples], dtype=np.int64)
                _, _, sat = combine(x_re, x_im, positions, content)
                for (_, out_cycle), flag in zip(samples, sat):
                    if flag:
                        flags.overflow(b, out_cycle, True)
        flags.sort()
        self.figure(f"port events: {len(flags.mismatch[0])} partial beats, {len(flags.sat[0])} "
                    f"beats with ingest saturation, output saturation in "
                    f"{[len(set(o[0])) for o in flags.overflows]} beats, "
                    f"{[len(set(o[1])) for o in flags.overflows]} more open")
        return flags

    def check_port_bits(self, cycle, seen, epoch):
        """LANE_MISMATCH, ELEM_SAT and BEAMb_OVERFLOW at the cycles of Interrupts."""
        flags = self.port_events(epoch)
        bits = {REG["AYB_INT_LANE_MISMATCH"]: flags.mismatch, REG["AYB_INT_ELEM_SAT"]: flags.sat,
                REG["AYB_INT_BEAM0_OVERFLOW"]: flags.overflows[0],
                REG["AYB_INT_BEAM1_OVERFLOW"]: flags.overflows[1]}
        for bit, events in bits.items():
            clears = [c for c, mask in epoch["int_clears"] if mask >> bit & 1]
            expected = sticky_state(events, clears, cycle)
            if expected is not None:
                self.check_known("port-bits", (seen >> bit & 1) == expected,
                                 f"INT_STATUS bit {bit} read in cycle {cycle}: "
                                 f"{seen >> bit & 1}, expected {expected} from the port events")

    def check_elem_sat(self, cycle, seen, epoch):
        flags = self.port_events(epoch)
        for e in range(16):
            clears = [c for c, mask in flags.elem_clears if mask >> e & 1]
            expected = sticky_state(flags.elements[e], clears, cycle)
            self.check_known("port-bits", (seen >> e & 1) == expected,
                             f"ELEM_SAT bit {e} read in cycle {cycle}: {seen >> e & 1}, "
                             f"expected {expected} from the ingest model")
        self.check(seen >> 16 == 0, f"ELEM_SAT read in cycle {cycle}: 0x{seen:08x}, "
                   f"bits above 15 set")

    def check_quiet_faults(self, cycle, seen, epoch):
        """SOLVE_FAULT and BEAMb_FAULT read 0 while no solve of the epoch has set them."""
        if any(s.result == "unknown" for s in epoch["solves"]):
            return
        for bit in (REG["AYB_INT_SOLVE_FAULT"], REG["AYB_INT_BEAM0_FAULT"],
                    REG["AYB_INT_BEAM1_FAULT"]):
            if any(event["bit"] == bit for event in epoch["int_events"]):
                continue
            self.check_known("quiet-faults", not seen >> bit & 1,
                             f"INT_STATUS bit {bit} read in cycle {cycle}: 1, expected 0 with "
                             f"no fault in any solve")

    def check_solve_cycles(self, cycle, seen, solve):
        """SOLVE_CYCLES against the last solve whose values a read in cycle sees.

        The value counts to the last shadow write of the write schedule, which
        moves earlier when a beam leaves.
        """
        self.check(seen <= ADAPT_LIMIT, f"SOLVE_CYCLES {seen} over {ADAPT_LIMIT}")
        if solve is None:
            self.check(seen == 0, f"SOLVE_CYCLES read in cycle {cycle}: {seen}, expected the "
                       f"reset value 0")
            return
        expected = solve_cycles(solve)
        start = solve.end_participants
        if list(start) == solve.participants:
            self.check(expected - solve.delay == SOLVE_CYCLES[start],
                       f"solve {solve.number}: schedule gives {expected} clocks with "
                       f"{solve.delay} held, the specification's table {SOLVE_CYCLES[start]}")
            if seen not in self.cycles_by_set.setdefault(start, set()):
                held = f" plus {solve.delay} held" if solve.delay else ""
                self.figure(f"SOLVE_CYCLES {seen} with beams {list(start)} taking part, "
                            f"specified {SOLVE_CYCLES[start]}{held}")
            self.cycles_by_set[start].add(seen)
        self.check(seen == expected, f"SOLVE_CYCLES read in cycle {cycle}: {seen}, expected "
                   f"{expected} for solve {solve.number} (beams {list(start)} at the window "
                   f"end, {solve.participants} stayed)")

    def check_int_status(self, cycle, seen, epoch):
        """Engine status bits against the cycle from which each event shows.

        The swap, late, discard and WINDOW_LATE bits are checked even without
        an event, because every swap, discard and deferred start comes from the
        model. A write of 1
        taken in or after the cycle from which an event shows clears it, and one
        taken earlier does not.
        """
        always = {REG[f"AYB_INT_BEAM0_{name}"] + b for name in ("SWAP", "LATE", "DISCARD")
                  for b in range(2)} | {REG["AYB_INT_WINDOW_LATE"]}
        events = {}
        for event in epoch["int_events"]:
            events.setdefault(event["bit"], []).append(event_from(event))
        for bit in sorted(set(events) | always):
            clears = [c for c, mask in epoch["int_clears"] if mask >> bit & 1 and c < cycle]
            since = clears[-1] if clears else -1
            expected = int(any(start is not None and start <= cycle and since < start
                               for start in events.get(bit, [])))
            self.check((seen >> bit & 1) == expected, f"INT_STATUS bit {bit} read in cycle "
                       f"{cycle}: {seen >> bit & 1}, expected {expected}")

    def check_beam_read(self, cycle, addr, seen, epoch):
        b = addr // BEAM_BASE - 1
        offset = addr % BEAM_BASE
        if b > 1:
            return
        beam = epoch["beams"][b]
        if offset == REG["AYB_BEAM_STATUS"]:
            self.check_beam_status(b, cycle, seen, beam)
            return
        scale_offset = REG["AYB_BEAM_SHADOW_SCALE"]
        ttd_offsets = (REG["AYB_BEAM_SHADOW_TTD_LO"], REG["AYB_BEAM_SHADOW_TTD_HI"])
        shadow_w = REG["AYB_BEAM_SHADOW_W"] <= offset < REG["AYB_BEAM_LIVE_W"]
        if offset == scale_offset or offset in ttd_offsets or shadow_w:
            marks = [m for m in beam.marks if m[0] is None or m[0] < cycle]
            content = marks[-1][1]
            if content is None:
                return
            # in the cycle after a swap beat the shadow registers show the bank that goes live
            deciding = [f for f in beam.flips if f["cycle"] + SWAP_DECIDE == cycle]
            if deciding:
                content = deciding[-1]["content"]
            base = REG["AYB_BEAM_SHADOW_W"]
            where = "shadow"
        else:
            flips = [f for f in beam.flips if f["cycle"] + SWAP_DECIDE < cycle]
            content = flips[-1]["content"] if flips else Bank()
            base = REG["AYB_BEAM_LIVE_W"]
            scale_offset = REG["AYB_BEAM_LIVE_SCALE"]
            ttd_offsets = (REG["AYB_BEAM_LIVE_TTD_LO"], REG["AYB_BEAM_LIVE_TTD_HI"])
            where = "live"
        expected = None
        if base <= offset < base + 0x100:
            expected = content.weights[(offset - base) // 4]
        elif offset == scale_offset:
            expected = content.scale_word()
        elif offset in ttd_offsets:
            expected = content.ttd_word(offset == ttd_offsets[1])
        if expected is None:
            return
        allowed = expected if isinstance(expected, tuple) else (expected,)
        text = " or ".join(f"0x{value:08x}" for value in allowed)
        self.check(seen in allowed, f"beam {b} read 0x{offset:03x} ({where}) in cycle {cycle}: "
                   f"0x{seen:08x}, expected {text} from the model")

    def check_commit_busy(self, b, cycle, busy, beam):
        commits = [c for c in beam.commits if c["request"] < cycle]
        if not commits:
            return
        commit = commits[-1]
        commit["reads"].append((cycle, busy))
        expected = commit_busy_rule(commit, cycle)
        case = (f"beam {b} BEAM_STATUS read in cycle {cycle}: COMMIT_BUSY {busy}, expected "
                f"{expected} after the commit taken in cycle {commit['request']}")
        if commit["start"] is not None:
            case += f", copy from cycle {commit['start']}"
        self.check(busy == expected, case)

    def check_beam_status(self, b, cycle, seen, beam):
        """LIVE, AUTO, COMMIT_BUSY, HOST_OWNS and SHADOW_BUSY of BEAM_STATUS.

        The host owns the shadow exactly while ADAPTIVE is clear. AUTO reads set
        for a beam that takes part in a solve from the third cycle after the
        window-end beat up to the cycle after its swap beat, or up to the cycle
        after a clear or an abort. LIVE and SHADOW_BUSY follow the swap beats,
        with the new roles from the second cycle after the beat.
        """
        marks = [m for m in beam.marks if m[0] is None or m[0] < cycle]
        adaptive = marks[-1][2]
        host = seen >> 4 & 1
        self.check(host == (not adaptive), f"beam {b} BEAM_STATUS read in cycle {cycle}: "
                   f"HOST_OWNS {host}, expected {int(not adaptive)}")
        auto = pending_state(beam.pendings, cycle)
        self.check((seen >> 2 & 1) == auto, f"beam {b} BEAM_STATUS read in cycle {cycle}: "
                   f"AUTO {seen >> 2 & 1}, expected {auto} "
                   f"({'adaptive' if adaptive else 'manual'})")
        self.check_commit_busy(b, cycle, seen >> 3 & 1, beam)
        busy = int(any(f["cycle"] + SHADOW_BUSY[0] <= cycle <= f["cycle"] + SHADOW_BUSY[1]
                       for f in beam.flips))
        self.check((seen >> 5 & 1) == busy, f"beam {b} BEAM_STATUS read in cycle {cycle}: "
                   f"SHADOW_BUSY {seen >> 5 & 1}, expected {busy} from the swaps")
        flips = [f for f in beam.flips if f["cycle"] + SWAP_DECIDE < cycle]
        live = flips[-1]["bank"] if flips else 0
        self.check((seen & 1) == live, f"beam {b} BEAM_STATUS read in cycle {cycle}: LIVE "
                   f"{seen & 1}, expected {live} from the swaps")


def ram_read_taken(opened, clear_end, copies):
    """Cycle in which a constraint RAM read is taken (APB access).

    The read is taken in the first cycle from opened on that is at or after
    clear_end and outside every copy of its beam, a copy that starts in cycle k
    holding the RAM in cycles k to k + 256. The engine's own reads of the
    committed copy never delay the host.
    """
    taken = max(opened, clear_end)
    moved = True
    while moved:
        moved = False
        for start in copies:
            if start <= taken < start + COPY_BUSY:
                taken = start + COPY_BUSY
                moved = True
    return taken


def start_count(counted, interval):
    """Valid beats from the previous start beat to the next one after a WIN_INTERVAL write.

    counted is the count of the last valid beat before the cycle of the write,
    the start beat counting 0. The write applies from the beat in its own cycle
    (Solve and result), so a start at interval periods still comes if that count
    is ahead. Otherwise the next start is the first later beat whose count is a
    whole number of snapshot periods.
    """
    target = interval * SNAP_PERIOD
    if target > counted:
        return target
    return (counted // SNAP_PERIOD + 1) * SNAP_PERIOD


def engine_status(solves, aborts, cycle):
    """ENGINE_STATUS that a read in cycle returns (Global block).

    With the start beat in s and the window-end beat in c, WINDOW reads 1 from
    s + 2 to c + 141, READOUT from c + 142 to c + 403, SOLVE from c + 3 to the
    cycle before the solve ends and WRITE from the start of the write phase to
    two cycles before its end. After an abort in t every field reads 0 from
    t + 2 until the next window starts.
    """
    value = 0
    for solve in solves:
        last = min((a + 1 for a in aborts if a >= solve.start_cycle), default=None)
        spans = []
        end = solve.end_cycle
        spans.append((0, solve.start_cycle + ENGINE_WINDOW_FROM,
                      None if end is None else end + READOUT_START - 1))
        if end is not None:
            spans.append((1, end + READOUT_START, end + READOUT_LAST))
            if solve.done_cycle is not None and not solve.aborted:
                spans.append((2, end + ENGINE_SOLVE_FROM, solve.done_cycle - 1))
            elif solve.aborted:
                spans.append((2, end + ENGINE_SOLVE_FROM, None))
            if solve.phase_end is not None:
                spans.append((3, end + WRITE_PHASE, solve.phase_end - PHASE_TAIL))
        for field, first, through in spans:
            if last is not None:
                through = last if through is None else min(through, last)
            if first <= cycle and (through is None or cycle <= through):
                value |= 1 << field
    return value


def commit_refused(ttd_ok, commits, cycle):
    """A commit request in cycle is refused for unequal pending TTD values or
    while the beam's COMMIT_BUSY is set by the last accepted commit."""
    return not ttd_ok or bool(commits) and bool(commit_busy_rule(commits[-1], cycle))


def win_end_index(ends, cycle):
    """Index that a WIN_END_LO read in cycle returns, from (end beat cycle, index)
    of every window end in order, 0 before the first."""
    shown = [index for end_cycle, index in ends if end_cycle + WIN_END_FROM <= cycle]
    return shown[-1] if shown else 0


def readout_over(cycle, end_cycles):
    """No read-out is in flight, so a window start can take the beat in cycle."""
    return all(cycle >= end + READOUT_LAST for end in end_cycles)


def commit_busy_rule(commit, cycle):
    """COMMIT_BUSY that a read in cycle must return after a commit.

    The bit reads set from the cycle after the request until the commit takes
    effect, COPY_LENGTH cycles after its copy starts (Beam configuration).
    """
    start = commit["start"]
    if start is None:
        return 1
    return int(cycle <= start + COPY_LENGTH)


def solve_cycles(solve):
    """SOLVE_CYCLES of a solve (Solve and result).

    It counts to the last shadow write, or to the end of the write phase when
    the solve wrote nothing. A clear of beam 1 between beam 0's last write and
    its own first ends the solve in the cycle of the clear, which comes after
    that write and so is not counted.
    """
    last = solve.last_shadow if solve.wrote else solve.phase_end
    return last - solve.end_cycle


def status_from(solve):
    """First cycle in which a read returns the solve's SOLVE_STATUS and SOLVE_CYCLES."""
    first = solve.phase_end + STATUS_FROM
    if solve.abort_cycle is not None:
        first = min(first, solve.abort_cycle + ABORT_STATUS[0])
    return first


def reported_beams(solve):
    """Beams reported in the status of a solve (Solve and result).

    They took part at the window end and had not left before the cycle in which
    the status is taken, which is the end of the write phase, or the cycle after
    an abort that brings the status forward.
    """
    taken = status_from(solve) - 1
    return [b for b in solve.end_participants or ()
            if solve.clears.get(b) is None or solve.clears[b] >= taken]


def status_word(solve):
    """SOLVE_STATUS of a solve, with cause 0 and no fault bit for a beam not reported."""
    word = solve.result.status_word()
    reported = reported_beams(solve)
    for b in range(2):
        if b not in reported:
            word &= ~(1 << (1 + b) | 0xF << (16 + 4 * b))
    return word


def event_from(event):
    """First cycle in which a read shows the event's bit, None if it never comes."""
    if event["solve"] is not None:
        solve = event["solve"]
        beam = event["bit"] - REG["AYB_INT_BEAM0_FAULT"]
        if beam in (0, 1) and beam not in reported_beams(solve):
            return None
        first = solve.phase_end + INT_FROM["SOLVE"]
        if solve.abort_cycle is not None:
            first = min(first, solve.abort_cycle + ABORT_STATUS[1])
        return first
    if event["commit"] is not None:
        return event["commit"]["start"] + COPY_LENGTH + INT_FROM["COMMIT"]
    return event["from"]


def close_pending(pending, cycle):
    """AUTO reads set up to cycle at the latest."""
    if pending["to"] is None:
        pending["to"] = cycle


def pending_state(pendings, cycle):
    """AUTO: 1 while any automatic swap of the beam is pending, else 0."""
    return int(any(p["from"] <= cycle and (p["to"] is None or cycle <= p["to"])
                   for p in pendings))


class PortFlags:
    """Events of the status bits that the lane and beam ports set.

    Each event is the cycle from which a read shows it, in a list of certain
    events or of uncertain ones, which may or may not have set the bit.
    """

    def __init__(self):
        self.mismatch = ([], [])
        self.sat = ([], [])
        self.elements = [([], []) for _ in range(16)]
        self.overflows = (([], []), ([], []))
        self.elem_clears = []  # (cycle, mask) of ELEM_SAT writes
        self.ready = False

    def partial(self, cycle):
        self.mismatch[0].append(cycle + MISMATCH_FROM)

    def beat(self, cycle, saturated):
        if saturated:
            self.sat[0].append(cycle + ELEM_SAT_FROM)
        for e in saturated:
            self.elements[e][0].append(cycle + ELEM_SAT_FROM)

    def overflow(self, b, out_cycle, certain):
        self.overflows[b][0 if certain else 1].append(out_cycle + OVERFLOW_FROM)

    def sort(self):
        for events in (self.mismatch, self.sat, *self.elements, *self.overflows):
            for firsts in events:
                firsts.sort()


def sticky_state(events, clears, cycle):
    """A sticky bit read in cycle: 1, 0 or None where only an uncertain event sets it.

    An event shows from its cycle f on. A clear taken in f - 1 or earlier
    leaves it, and one taken in f or later, before the read, removes it.
    """
    last = max((c for c in clears if c < cycle), default=-1)
    for state, firsts in zip((1, None), events):
        n = bisect.bisect_right(firsts, last)
        if n < len(firsts) and firsts[n] <= cycle:
            return state
    return 0


def combine(x_re, x_im, positions, bank):
    """Combiner output of a bank at the given positions (interface definition)."""
    w_re = np.array([s16(w) for w in bank.weights], dtype=np.int64)
    w_im = np.array([s16(w >> 16) for w in bank.weights], dtype=np.int64)
    v_re = np.zeros((len(positions), 64), dtype=np.int64)
    v_im = np.zeros((len(positions), 64), dtype=np.int64)
    for e in range(16):
        for k in range(4):
            q = positions - bank.ttd[e] - k
            ok = q >= 0
            v_re[ok, 4 * e + k] = x_re[e, q[ok]]
            v_im[ok, 4 * e + k] = x_im[e, q[ok]]
    acc_re = v_re @ w_re + v_im @ w_im
    acc_im = v_im @ w_re - v_re @ w_im
    shift = min(47, max(0, bank.shift - bank.exponent))
    y_re = rne_array(acc_re, shift)
    y_im = rne_array(acc_im, shift)
    sat = (y_re != np.clip(y_re, -32768, 32767)) | (y_im != np.clip(y_im, -32768, 32767))
    return np.clip(y_re, -32768, 32767), np.clip(y_im, -32768, 32767), sat.astype(int)


def rne_array(values, shift):
    if shift == 0:
        return values
    quotient = values >> shift
    rest = values - (quotient << shift)
    half = 1 << (shift - 1)
    return quotient + ((rest > half) | ((rest == half) & (quotient & 1 == 1)))


# STIMULUS FILES


def generate(folder, names, seed):
    for name in names:
        meta = scenario.write_files(scenario.get(name, seed), folder)
        print(f"wrote {name} seed {seed}: {meta['beats']} beats, LOADING 0x{meta['loading']:08x}")


def check(path, verbose):
    log = parse_log(path)
    name = TEST_CASES.get(log.test)
    scn = scenario.get(name, log.seed) if name else None
    checker = Checker(log, scn)
    if scn is None:
        checker.check(False, f"test {log.test} has no adaptive scenario")
    checker.run_log()
    if checker.wait_range[1]:
        checker.figure(f"apb wait states {checker.wait_range[0]} to {checker.wait_range[1]}")
    status = "PASS" if checker.failed == 0 and checker.passed > 0 else "FAIL"
    print(f"{status} {log.test} seed {log.seed}: {checker.passed} passed, {checker.failed} failed")
    if checker.passed == 0:
        print("    nothing was compared")
    for line in log.measured:
        print(f"    measured {line}")
    if verbose or status == "FAIL":
        for line in checker.figures:
            print(f"    {line}")
    if checker.misses:
        print("    misses:")
        for case in checker.misses[:40]:
            print(f"      - {case}")
    for case in checker.known:
        print(f"    KNOWN {case}")
    return status == "PASS"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("logs", nargs="*")
    parser.add_argument("-v", "--verbose", action="store_true")
    parser.add_argument("--generate", metavar="FOLDER",
                        help="write stimulus and configuration files of the scenarios")
    parser.add_argument("--cases", nargs="*", default=None)
    parser.add_argument("--seed", type=int, default=1, help="scenario seed of --generate")
    args = parser.parse_args()
    if args.generate:
        generate(args.generate, args.cases or sorted(scenario.CASES), args.seed)
        return 0
    if not args.logs:
        print("FAIL: no log given")
        return 1
    results = []
    for path in args.logs:
        try:
            results.append(check(path, args.verbose))
        except Exception as error:  # any model crash fails the test
            traceback.print_exc()
            print(f"FAIL {path}: checker crashed ({error})")
            results.append(False)
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
