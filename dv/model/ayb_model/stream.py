from collections import Counter
from functools import lru_cache

import numpy as np

# SIZES AND TIMING
NUM_ELEM = 16
NUM_BEAM = 2
NUM_DOF = 64
LATENCY = 18
CNT_MASK = (1 << 48) - 1
HALF_RANGE = 1 << 47
SWAP_DECIDE = 1  # a read in the cycle after the swap beat still sees the old roles
SHADOW_BUSY = (2, 8)  # cycles after the swap beat in which SHADOW_BUSY reads high
SHADOW_HOLD = 9  # first cycle after the swap beat for a write to the new shadow
HOLD_FROM = 2  # first cycle after the swap beat in which the shadow is held
RAM_CLEAR = 256  # cycles out of reset in which the constraint RAMs are cleared
WAITS_MAX = {"shadow": 13, "ram_write": 257, "ram_read": 511}
COPY_LENGTH = 256  # a commit copy that starts in cycle k takes effect in k + 256

# Cycles from an event to the first read that shows its INT_STATUS bit
# (Interrupts): a partial or saturating beat on the lane ports, a saturating
# beat on the beam ports, a swap beat, the write that sets ADAPTIVE, the cycle
# in which a commit takes effect, and an abort.
MISMATCH_FROM = 2
ELEM_SAT_FROM = 5
OVERFLOW_FROM = 1
SWAP_FROM = 3
ARM_CANCEL_FROM = 3
COMMIT_FROM = 2
ABORT_DONE_FROM = 4

# REGISTER MAP
REG_ID = 0x000
REG_VERSION = 0x004
REG_ENGINE_CTRL = 0x008
REG_ENGINE_STATUS = 0x00C
REG_INT_STATUS = 0x010
REG_INT_ENABLE = 0x014
REG_COUNTER_LO = 0x018
REG_COUNTER_HI = 0x01C
REG_ELEM_SAT = 0x020
REG_WIN_INTERVAL = 0x024
REG_SWAP_OFFSET = 0x028
REG_LOADING = 0x02C
REG_WIN_END_LO = 0x030
REG_WIN_END_HI = 0x034
REG_SOLVE_STATUS = 0x038
REG_SOLVE_CYCLES = 0x03C
ELEM_BASE = 0x100
ELEM_STRIDE = 8
BEAM_BASE = 0x1000

B_CTRL = 0x000
B_STATUS = 0x004
B_ARM_LO = 0x008
B_ARM_HI = 0x00C
B_SHADOW_SCALE = 0x010
B_SHADOW_TTD_LO = 0x014
B_SHADOW_TTD_HI = 0x018
B_LIVE_SCALE = 0x020
B_LIVE_TTD_LO = 0x024
B_LIVE_TTD_HI = 0x028
B_CFG_COMMIT = 0x030
B_CFG_K = 0x034
B_CFG_SCALE = 0x038
B_CFG_TTD_LO = 0x03C
B_CFG_TTD_HI = 0x040
B_CFG_F = 0x050
B_SHADOW_W = 0x100
B_LIVE_W = 0x200
B_CFG_QW = 0x300
B_CFG_C = 0x400

ID_VALUE = 0x41594246
VERSION_VALUE = 0x00010000
SCALE_MASK = 0x3F3F

# INTERRUPT BITS
INT_LANE_MISMATCH = 0
INT_ELEM_SAT = 1
INT_OVERFLOW = (2, 3)
INT_SWAP = (4, 5)
INT_LATE = (6, 7)
INT_DISCARD = (13, 14)
INT_ARM_CANCEL = (15, 16)
INT_COMMIT = (17, 18)
INT_ABORT_DONE = 19
INT_W = 21
ENGINE_BITS = (8, 9, 10, 11, 12, 20)  # open once the engine has run

# COVER POINTS
COVER_POINTS = (
    "swap_even", "swap_odd", "swap_late", "swap_disabled_beam", "rearm_pending",
    "arm_in_swap_cycle", "preset_while_armed", "counter_wrap", "align_63", "ttd_15",
    "shift_below_0", "shift_above_47", "ingest_sat", "output_sat", "gap", "partial_beat",
    "reset_in_traffic", "access_first_cycle", "beat_first_cycle", "shadow_write_going_live",
    "shadow_write_held", "shadow_write_refused", "arm_refused", "arm_cancel", "commit_refused",
    "commit_accepted", "enable_mid_stream", "partial_strobe", "unprivileged_write",
    "status_clear", "clear_in_event_clock", "ram_access_held",
)


# ARITHMETIC
def sat16(value):
    return max(-32768, min(32767, value))


def rne(value, shift):
    """Divide by 2**shift, rounding to nearest with ties to even."""
    if shift == 0:
        return value
    quotient = value >> shift
    rest = value - (quotient << shift)
    half = 1 << (shift - 1)
    if rest > half or (rest == half and quotient & 1):
        quotient += 1
    return quotient


def s16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def s6(value):
    value &= 0x3F
    return value - 0x40 if value & 0x20 else value


def s16_array(words):
    return ((words & 0xFFFF) ^ 0x8000) - 0x8000


def rne14_array(values):
    """rne(value, 14) of every element, as floor((v + 2^13 - 1 + bit 14) / 2^14)."""
    return (values + 0x1FFF + (values >> 14 & 1)) >> 14


# INGEST ARITHMETIC
LANE_BYTES = NUM_ELEM * 8
LANE_MASK = (1 << (8 * LANE_BYTES)) - 1
INGEST_BLOCK = 2048  # beats calibrated ahead while the calibration and alignment hold
TAP_ELEMENT = np.repeat(np.arange(NUM_ELEM), 4)
TAP_DELAY = np.tile(np.arange(4), NUM_ELEM)
ELEMENT_ROW = np.arange(NUM_ELEM)[:, None]


@lru_cache(maxsize=256)
def calibration(cal):
    words = np.array([word & 0xFFFFFFFF for word in cal], dtype=np.int64)
    return s16_array(words)[:, None], s16_array(words >> 16)[:, None]


class LaneTable:
    """Full beats of a log in cycle order, with their I/Q words as (beats, 16, 2, 2)."""

    def __init__(self, log):
        self.cycles = sorted(c for c, (valid, _) in log.lanes.items() if valid == 0xFFFF)
        self.index = {cycle: n for n, cycle in enumerate(self.cycles)}
        data = b"".join((log.lanes[c][1] & LANE_MASK).to_bytes(LANE_BYTES, "little")
                        for c in self.cycles)
        self.words = np.frombuffer(data, dtype="<i2").reshape(-1, NUM_ELEM, 2, 2)


class Ingest:
    """Calibrated and aligned samples of every element, indexed by position.

    A beat's samples depend only on its lane words and on the calibration and
    alignment in force when it is taken, so a block of the following beats is
    computed at once and computed again from the beat where either setting
    changes.
    """

    def __init__(self, table):
        self.table = table
        self.size = 0
        self.next_beat = None
        self.block_start = 0
        self.block_end = 0
        self.block_cal = None
        self.block_align = None
        self.raw_re = self.raw_im = self.aligned_re = self.aligned_im = None

    def reserve(self, size):
        if self.raw_re is None:
            shape = (NUM_ELEM, max(1024, size))
            self.raw_re = np.zeros(shape, dtype=np.int64)
            self.raw_im = np.zeros(shape, dtype=np.int64)
            self.aligned_re = np.zeros(shape, dtype=np.int64)
            self.aligned_im = np.zeros(shape, dtype=np.int64)
        while self.raw_re.shape[1] < size:
            for name in ("raw_re", "raw_im", "aligned_re", "aligned_im"):
                array = getattr(self, name)
                setattr(self, name, np.concatenate([array, np.zeros_like(array)], axis=1))

    def compute_block(self, beat, cal, align):
        end = min(beat + INGEST_BLOCK, len(self.table.cycles))
        count = end - beat
        first = self.size
        last = first + 2 * count
        self.reserve(last)

        # calibration
        words = self.table.words[beat:end].astype(np.int64).transpose(1, 0, 2, 3)
        i_in = words[:, :, :, 0].reshape(NUM_ELEM, 2 * count)
        q_in = words[:, :, :, 1].reshape(NUM_ELEM, 2 * count)
        cal_i, cal_q = calibration(tuple(cal))
        real = rne14_array(i_in * cal_i - q_in * cal_q)
        imag = rne14_array(i_in * cal_q + q_in * cal_i)
        sample_re = np.minimum(np.maximum(real, -32768), 32767)
        sample_im = np.minimum(np.maximum(imag, -32768), 32767)
        self.raw_re[:, first:last] = sample_re
        self.raw_im[:, first:last] = sample_im

        # alignment
        source = np.arange(first, last)[None, :] - np.array(align, dtype=np.int64)[:, None]
        valid = source >= 0
        source = np.where(valid, source, 0)
        self.aligned_re[:, first:last] = np.where(valid, self.raw_re[ELEMENT_ROW, source], 0)
        self.aligned_im[:, first:last] = np.where(valid, self.raw_im[ELEMENT_ROW, source], 0)

        saturated = ((sample_re != real) | (sample_im != imag)).reshape(NUM_ELEM, count, 2)
        self.block_saturated = saturated.any(axis=2)
        self.block_count = saturated.sum(axis=(0, 2)).tolist()
        self.block_start = beat
        self.block_end = end
        self.block_cal = list(cal)
        self.block_align = list(align)

    def take(self, cycle, cal, align):
        """Add the beat of that cycle (two positions).

        Return the elements with a saturated sample and the number of such samples.
        """
        beat = self.table.index[cycle]
        if beat != self.next_beat or beat >= self.block_end or cal != self.block_cal or \
                align != self.block_align:
            self.compute_block(beat, cal, align)
        self.next_beat = beat + 1
        self.size += 2
        offset = beat - self.block_start
        count = self.block_count[offset]
        if not count:
            return [], 0
        return np.flatnonzero(self.block_saturated[:, offset]).tolist(), count

    def taps(self, position, ttd):
        """Tap vector v[4e + k] = x_e[p - T_e - k] at one position, zero before position 0."""
        source = position - np.array(ttd, dtype=np.int64)[TAP_ELEMENT] - TAP_DELAY
        valid = source >= 0
        source = np.where(valid, source, 0)
        return (np.where(valid, self.aligned_re[TAP_ELEMENT, source], 0),
                np.where(valid, self.aligned_im[TAP_ELEMENT, source], 0))

    def aligned(self):
        if self.raw_re is None:
            empty = np.zeros((NUM_ELEM, 0), dtype=np.int64)
            return empty, empty.copy()
        return self.aligned_re[:, :self.size].copy(), self.aligned_im[:, :self.size].copy()


def strobe_mask(strb):
    mask = 0
    for byte in range(4):
        if strb >> byte & 1:
            mask |= 0xFF << (8 * byte)
    return mask


# ADDRESS CLASSES
def decode(addr):
    """Return (kind, beam or element, offset) for a word address."""
    addr &= 0xFFFC
    if addr < 0x40:
        return "global", None, addr
    if ELEM_BASE <= addr < ELEM_BASE + NUM_ELEM * ELEM_STRIDE:
        return "elem", (addr - ELEM_BASE) // ELEM_STRIDE, (addr - ELEM_BASE) % ELEM_STRIDE
    if BEAM_BASE <= addr < BEAM_BASE * 3:
        beam = addr // BEAM_BASE - 1
        offset = addr % BEAM_BASE
        mapped = (offset <= 0x018 or 0x020 <= offset <= 0x028 or 0x030 <= offset <= 0x040
                  or 0x050 <= offset <= 0x05C or 0x100 <= offset <= 0x7FC)
        if mapped:
            return "beam", beam, offset
    return None, None, addr


def is_ram(offset):
    return offset >= B_CFG_QW


def is_shadow(offset):
    return offset in (B_SHADOW_SCALE, B_SHADOW_TTD_LO, B_SHADOW_TTD_HI) or \
        B_SHADOW_W <= offset < B_LIVE_W


def read_lag(addr):
    """Cycles from the cycle a read is taken to its completing cycle."""
    kind, _, offset = decode(addr)
    if kind == "global":
        return 2 if offset in (REG_COUNTER_LO, REG_COUNTER_HI) else 1
    if kind == "beam":
        return 1 if offset in (B_CTRL, B_STATUS) else 2
    return 1


# LOG
class Log:
    def __init__(self):
        self.test = "?"
        self.seed = 0
        self.rst = {}
        self.lanes = {}
        self.apb = {}  # completing cycle -> access
        self.taken = {}  # cycle the access is taken -> access
        self.outs = ({}, {})
        self.measured = []
        self.errors = []
        self.end = None
        self.holds = {}  # cycle -> beams whose engine hold the testbench forced high


def parse_log(path):
    log = Log()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            field = line.split()
            if not field:
                continue
            try:
                kind = field[0]
                if kind == "T":
                    log.test = field[1]
                    log.seed = int(field[2])
                elif kind == "S":
                    log.rst[int(field[1])] = int(field[2])
                elif kind == "L":
                    log.lanes[int(field[1])] = (int(field[2], 16), int(field[3], 16))
                elif kind == "A":
                    cycle = int(field[1])
                    if cycle in log.apb:
                        log.errors.append(f"line {number}: two APB completions in cycle {cycle}")
                    log.apb[cycle] = {
                        "setup": int(field[2]),
                        "write": field[3] == "W",
                        "addr": int(field[4], 16),
                        "wdata": int(field[5], 16),
                        "strb": int(field[6], 16),
                        "prot": int(field[7], 16),
                        "err": int(field[8]),
                        "rdata": int(field[9], 16),
                        "irq": int(field[10]),
                    }
                elif kind == "O":
                    log.outs[int(field[2])][int(field[1])] = (int(field[3], 16), int(field[4], 16))
                elif kind == "H":
                    log.holds[int(field[1])] = int(field[2])
                elif kind == "M":
                    log.measured.append(" ".join(field[1:]))
                elif kind == "X":
                    log.errors.append(" ".join(field[1:]))
                elif kind == "E":
                    log.end = int(field[1])
                else:
                    log.errors.append(f"line {number}: unknown record {kind}")
            except (IndexError, ValueError):
                log.errors.append(f"line {number}: cannot parse '{line.strip()}'")
    if log.end is None:
        log.errors.append("log has no end record (run did not finish)")

    # An access is taken one cycle before it completes, a read of the weight bank
    # or of the configuration store two cycles before.
    for cycle, access in log.apb.items():
        access["done"] = cycle
        access["first"] = access["setup"] + 1
        lag = read_lag(access["addr"]) if not access["write"] else 1
        access["taken"] = cycle - lag
        if access["taken"] in log.taken:
            log.errors.append(f"two APB accesses taken in cycle {access['taken']}")
        log.taken[access["taken"]] = access
    return log


def first_after_reset(log, in_reset):
    """Move the first access cycle of an access held through a reset to the release.

    A host that keeps PSEL and PENABLE high through a reset starts its access
    again in the first cycle out of reset.
    """
    for access in log.apb.values():
        for cycle in range(access["done"] - 1, access["first"] - 1, -1):
            if in_reset.get(cycle):
                access["first"] = cycle + 1
                break


# STICKY STATUS
class Sticky:
    """One sticky status bit, from the first cycle in which each event reads set.

    A clear taken in cycle t removes every event that reads set in t or
    earlier and leaves one that reads set from t + 1 on (Interrupts).
    """

    def __init__(self):
        self.firsts = []  # first cycles of the events not yet cleared
        self.kept = False  # the last clear was taken the cycle before an event showed

    def event(self, first, now):
        self.firsts.append(first)
        if len(self.firsts) > 64:
            # one shown event stands for all, because any clear removes them together
            shown = [f for f in self.firsts if f <= now]
            self.firsts = ([min(shown)] if shown else []) + [f for f in self.firsts if f > now]

    def clear(self, cycle):
        self.kept = cycle + 1 in self.firsts
        self.firsts = [f for f in self.firsts if f > cycle]

    def expect(self, cycle):
        return int(any(f <= cycle for f in self.firsts))


class Bank:
    def __init__(self):
        self.weights = [0] * NUM_DOF
        self.exponent = 0
        self.shift = 0
        self.ttd = [0] * NUM_ELEM

    def scale_word(self):
        return (self.exponent & 0x3F) | (self.shift & 0x3F) << 8

    def ttd_word(self, high):
        word = 0
        for e in range(8):
            word |= (self.ttd[8 * high + e] & 0xF) << (4 * e)
        return word


class BeamConfig:
    def __init__(self):
        self.k = 1
        self.scale = 0
        self.ttd = [0, 0]
        self.f = [0] * 4
        self.qw = [0] * NUM_DOF  # the constraint RAMs are cleared after reset
        self.c = [0] * 256

    def copy(self):
        other = BeamConfig()
        other.k = self.k
        other.scale = self.scale
        other.ttd = list(self.ttd)
        other.f = list(self.f)
        other.qw = list(self.qw)
        other.c = list(self.c)
        return other

    def ttd_equal(self):
        first = self.ttd[0] & 0xF
        return all((word >> (4 * e)) & 0xF == first for word in self.ttd for e in range(8))


class Beam:
    def __init__(self):
        self.enable = 0
        self.adaptive = 0
        self.arm_hi = 0
        self.arm_read = 0
        self.armed = False
        self.arm_index = 0
        self.banks = [Bank(), Bank()]
        self.live = 0
        self.swaps = []
        self.pending = BeamConfig()
        self.committed = BeamConfig()
        self.commit_cycle = None  # last accepted commit
        self.commit_start = None  # cycle its copy starts, None while the engine decides it
        self.cancel_cycle = None  # last write of ADAPTIVE that cancelled an arm
        self.engine_owned = False  # adaptive while the engine ran: banks no longer modelled


# MODEL
class StreamModel:
    def __init__(self, log):
        self.log = log
        self.lanes = LaneTable(log)
        self.passed = 0
        self.failed = 0
        self.cases = []
        self.notes = []
        self.figures = {}
        self.unchecked = 0
        self.cover = Counter()
        self.reset_state()

    def reset_state(self):
        self.cal = [0x00004000] * NUM_ELEM
        self.align = [0] * NUM_ELEM
        self.int_enable = 0
        self.status = [Sticky() for _ in range(INT_W)]
        self.elem_sat = [Sticky() for _ in range(NUM_ELEM)]
        self.counter = 0
        self.counter_hold = 0
        self.counter_latch = 0
        self.counter_history = []
        self.win_interval = 563
        self.swap_offset = 28800
        self.loading = 0
        self.run = 0
        self.engine_used = False
        self.beams = [Beam(), Beam()]
        self.position = 0
        self.ingest = Ingest(self.lanes)
        self.flight = []
        self.release_cycle = 0

    # RESULTS
    def check(self, ok, case):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            if len(self.cases) < 12:
                self.cases.append(case)

    def figure(self, key, value):
        self.figures.setdefault(key, []).append(value)

    # RESET
    def reset_cycles(self):
        """Cycles in reset: rst_n low in the cycle or in one of the two before."""
        rst = self.log.rst
        value = rst.get(0, 0)
        history = []
        in_reset = {}
        for cycle in range(self.log.end + 1):
            value = rst.get(cycle, value)
            history.append(value)
            in_reset[cycle] = not (value and cycle >= 2 and history[cycle - 1] and history[cycle - 2])
        return in_reset

    # INGEST
    def take_beat(self, cycle, data):
        position = self.position
        elements, count = self.ingest.take(cycle, self.cal, self.align)
        for e in elements:
            self.elem_sat[e].event(cycle + ELEM_SAT_FROM, cycle)
        if count:
            self.status[INT_ELEM_SAT].event(cycle + ELEM_SAT_FROM, cycle)
            self.cover["ingest_sat"] += count
        if 63 in self.align:
            self.cover["align_63"] += self.align.count(63)

        # bank tags and swaps
        index = self.counter
        tags = []
        enables = []
        for b, beam in enumerate(self.beams):
            lane_tags = [beam.live, beam.live]
            if beam.armed and not beam.adaptive:
                for lane in range(2):
                    sample = (index + lane) & CNT_MASK
                    if (sample - beam.arm_index) & CNT_MASK < HALF_RANGE:
                        beam.live ^= 1
                        for later in range(lane, 2):
                            lane_tags[later] = beam.live
                        beam.armed = False
                        beam.swaps.append(cycle)
                        self.status[INT_SWAP[b]].event(cycle + SWAP_FROM, cycle)
                        late = sample != beam.arm_index
                        if late:
                            self.status[INT_LATE[b]].event(cycle + SWAP_FROM, cycle)
                            self.cover["swap_late"] += 1
                        else:
                            self.cover["swap_odd" if sample & 1 else "swap_even"] += 1
                        if not beam.enable:
                            self.cover["swap_disabled_beam"] += 1
                        self.figure(f"beam{b}_swap", f"{sample}@{cycle}{'(late)' if late else ''}")
                        break
            tags.append(lane_tags)
            enables.append(beam.enable)
        self.flight.append({"cycle": cycle, "position": position, "index": index,
                            "tags": tags, "enables": enables})
        self.position += 2
        if self.counter + 2 > CNT_MASK:
            self.cover["counter_wrap"] += 1
        self.counter = (self.counter + 2) & CNT_MASK

    # COMBINER
    def form(self, beat):
        results = []
        for b, beam in enumerate(self.beams):
            if not beat["enables"][b]:
                results.append(None)
                continue
            samples = []
            for lane in range(2):
                bank = beam.banks[beat["tags"][b][lane]]
                p = beat["position"] + lane
                x_re, x_im = self.ingest.taps(p, bank.ttd)
                words = np.array(bank.weights, dtype=np.int64)
                w_re = s16_array(words)
                w_im = s16_array(words >> 16)
                acc_re = int(np.dot(w_re, x_re) + np.dot(w_im, x_im))
                acc_im = int(np.dot(w_re, x_im) - np.dot(w_im, x_re))
                if max(bank.ttd) == 15:
                    self.cover["ttd_15"] += 1
                raw_shift = bank.shift - s6(bank.exponent)
                if raw_shift < 0:
                    self.cover["shift_below_0"] += 1
                if raw_shift > 47:
                    self.cover["shift_above_47"] += 1
                shift = min(47, max(0, raw_shift))
                y_re = rne(acc_re, shift)
                y_im = rne(acc_im, shift)
                sat = sat16(y_re) != y_re or sat16(y_im) != y_im
                samples.append((sat16(y_re), sat16(y_im), sat, beat["tags"][b][lane]))
            tdata = 0
            tuser = 0
            for lane, (y_re, y_im, sat, tag) in enumerate(samples):
                tdata |= (y_re & 0xFFFF) << (32 * lane) | (y_im & 0xFFFF) << (32 * lane + 16)
                tuser |= (int(sat) | tag << 1) << (2 * lane)
                if sat:
                    self.status[INT_OVERFLOW[b]].event(beat["cycle"] + LATENCY + OVERFLOW_FROM,
                                                       beat["cycle"])
                    self.cover["output_sat"] += 1
            results.append((tdata, tuser))
        beat["out"] = results

    # REGISTERS
    def decode(self, addr):
        return decode(addr)

    def live_seen(self, beam, cycle):
        """Live bank as a read in cycle sees it, the roles changing from s + 2."""
        return beam.live ^ (sum(c + SWAP_DECIDE == cycle for c in beam.swaps[-2:]) & 1)

    def armed_seen(self, beam, cycle):
        """ARMED up to the cycle after the swap beat that fires it or the write that cancels it."""
        fired = bool(beam.swaps) and beam.swaps[-1] + SWAP_DECIDE == cycle
        return int(beam.armed or fired or beam.cancel_cycle == cycle - 1)

    def int_expect(self, cycle):
        value = 0
        open_mask = 0
        for bit, sticky in enumerate(self.status):
            expect = sticky.expect(cycle)
            if self.engine_used and bit in ENGINE_BITS:
                expect = None
            if self.engine_used and bit in INT_COMMIT:
                expect = None
            for b, beam in enumerate(self.beams):
                if beam.engine_owned and bit in (INT_SWAP[b], INT_LATE[b], INT_DISCARD[b]):
                    expect = None
            if expect is None:
                open_mask |= 1 << bit
            elif expect:
                value |= 1 << bit
        return value, open_mask

    def read(self, cycle, addr):
        """Return (err, value, open_mask, note) for a read; open bits are not compared."""
        kind, unit, offset = self.decode(addr)
        if kind is None:
            return 1, 0, 0, None
        if kind == "elem":
            return 0, self.cal[unit] if offset == 0 else self.align[unit], 0, None
        if kind == "global":
            if offset == REG_ID:
                return 0, ID_VALUE, 0, None
            if offset == REG_VERSION:
                return 0, VERSION_VALUE, 0, None
            if offset == REG_ENGINE_CTRL:
                return 0, self.run, 0, None
            if offset in (REG_ENGINE_STATUS, REG_WIN_END_LO, REG_WIN_END_HI,
                          REG_SOLVE_STATUS, REG_SOLVE_CYCLES):
                if self.engine_used:
                    return 0, 0, 0xFFFFFFFF, "engine register"
                return 0, 0, 0, None
            if offset == REG_INT_STATUS:
                value, open_mask = self.int_expect(cycle)
                if any(sticky.kept and sticky.expect(cycle) for sticky in self.status):
                    self.cover["clear_in_event_clock"] += 1
                return 0, value, open_mask, None
            if offset == REG_INT_ENABLE:
                return 0, self.int_enable, 0, None
            if offset == REG_COUNTER_LO:
                return 0, None, 0, "counter"
            if offset == REG_COUNTER_HI:
                return 0, self.counter_latch, 0, None
            if offset == REG_ELEM_SAT:
                value = 0
                open_mask = 0
                for e, sticky in enumerate(self.elem_sat):
                    expect = sticky.expect(cycle)
                    if expect is None:
                        open_mask |= 1 << e
                    elif expect:
                        value |= 1 << e
                return 0, value, open_mask, None
            if offset == REG_WIN_INTERVAL:
                return 0, self.win_interval, 0, None
            if offset == REG_SWAP_OFFSET:
                return 0, self.swap_offset, 0, None
            if offset == REG_LOADING:
                return 0, self.loading, 0, None
            return 1, 0, 0, None
        beam = self.beams[unit]
        bank_open = 0xFFFFFFFF if beam.engine_owned else 0
        live_bank = self.live_seen(beam, cycle)
        live = beam.banks[live_bank]
        shadow = beam.banks[1 - live_bank]
        if offset == B_CTRL:
            return 0, beam.enable | beam.adaptive << 1, 0, None
        if offset == B_STATUS:
            shadow_busy = any(c + SHADOW_BUSY[0] <= cycle <= c + SHADOW_BUSY[1]
                              for c in beam.swaps[-4:])
            value = live_bank | self.armed_seen(beam, cycle) << 1 | \
                int(not beam.adaptive) << 4 | int(shadow_busy) << 5
            open_mask = 0
            busy = self.commit_busy(beam, cycle)
            if busy is None:
                open_mask |= 0x8
            else:
                value |= busy << 3
            if self.engine_used:
                open_mask |= 0x4
            if beam.engine_owned:
                open_mask |= 0x2D
            return 0, value, open_mask, None
        if offset == B_ARM_LO:
            return 0, beam.arm_read, 0, None
        if offset == B_ARM_HI:
            return 0, beam.arm_hi, 0, None
        if offset == B_SHADOW_SCALE:
            return 0, shadow.scale_word(), bank_open, None
        if offset in (B_SHADOW_TTD_LO, B_SHADOW_TTD_HI):
            return 0, shadow.ttd_word(offset == B_SHADOW_TTD_HI), bank_open, None
        if offset == B_LIVE_SCALE:
            return 0, live.scale_word(), bank_open, None
        if offset in (B_LIVE_TTD_LO, B_LIVE_TTD_HI):
            return 0, live.ttd_word(offset == B_LIVE_TTD_HI), bank_open, None
        if B_SHADOW_W <= offset < B_LIVE_W:
            return 0, shadow.weights[(offset - B_SHADOW_W) // 4], bank_open, None
        if B_LIVE_W <= offset < B_CFG_QW:
            return 0, live.weights[(offset - B_LIVE_W) // 4], bank_open, None
        if offset == B_CFG_COMMIT:
            return 0, 0, 0, None
        if offset == B_CFG_K:
            return 0, beam.pending.k, 0, None
        if offset == B_CFG_SCALE:
            return 0, beam.pending.scale, 0, None
        if offset in (B_CFG_TTD_LO, B_CFG_TTD_HI):
            return 0, beam.pending.ttd[offset == B_CFG_TTD_HI], 0, None
        if B_CFG_F <= offset < B_CFG_F + 16:
            return 0, beam.pending.f[(offset - B_CFG_F) // 4], 0, None
        if B_CFG_QW <= offset < B_CFG_C:
            value = beam.pending.qw[(offset - B_CFG_QW) // 4]
        else:
            value = beam.pending.c[(offset - B_CFG_C) // 4]
        if value is None:
            return 0, 0, 0xFFFFFFFF, "unwritten RAM word"
        return 0, value, 0, None

    def shadow_target(self, beam, cycle):
        """Bank that a shadow write completing in this cycle lands in."""
        if beam.swaps and beam.swaps[-1] == cycle - 1:
            return beam.live
        return 1 - beam.live

    def write(self, cycle, addr, data, strb, prot):
        """Apply a write and return (err, open) where open means err is not compared."""
        kind, unit, offset = self.decode(addr)
        if not prot & 1:
            self.cover["unprivileged_write"] += 1
        if strb not in (0, 0xF):
            self.cover["partial_strobe"] += 1
        if kind is None or not prot & 1:
            return 1, False
        mask = strobe_mask(strb)
        full = strb == 0xF

        def merge(old, field_mask=0xFFFFFFFF):
            return ((old & ~mask) | (data & mask)) & field_mask

        if kind == "elem":
            if offset == 0:
                self.cal[unit] = merge(self.cal[unit])
            else:
                self.align[unit] = merge(self.align[unit], 0x3F)
            return 0, False
        if kind == "global":
            if offset in (REG_ID, REG_VERSION, REG_ENGINE_STATUS, REG_WIN_END_LO, REG_WIN_END_HI,
                          REG_SOLVE_STATUS, REG_SOLVE_CYCLES):
                return 1, False
            if offset in (REG_ENGINE_CTRL, REG_COUNTER_LO):
                if strb == 0:
                    return 0, False
                if not full:
                    return 1, False
                if offset == REG_COUNTER_LO:
                    if data & 1:
                        return 1, False
                    self.counter = (self.counter_hold << 32 | data) & CNT_MASK
                    if any(beam.armed for beam in self.beams):
                        self.cover["preset_while_armed"] += 1
                    return 0, False
                if data & 4 or (self.run and not data & 1):
                    self.status[INT_ABORT_DONE].event(cycle + ABORT_DONE_FROM, cycle)
                self.run = data & 1
                if data & 0x7:
                    self.engine_used = True
                    for beam in self.beams:
                        beam.engine_owned |= bool(beam.adaptive)
                return 0, False
            if offset == REG_INT_STATUS:
                if data & mask:
                    self.cover["status_clear"] += 1
                for bit in range(INT_W):
                    if (data & mask) >> bit & 1:
                        self.status[bit].clear(cycle)
                return 0, False
            if offset == REG_ELEM_SAT:
                for e in range(NUM_ELEM):
                    if (data & mask) >> e & 1:
                        self.elem_sat[e].clear(cycle)
                return 0, False
            if offset == REG_INT_ENABLE:
                self.int_enable = merge(self.int_enable, (1 << INT_W) - 1)
                return 0, False
            if offset == REG_COUNTER_HI:
                self.counter_hold = merge(self.counter_hold, 0xFFFF)
                return 0, False
            if offset == REG_WIN_INTERVAL:
                value = merge(self.win_interval, 0x3FF)
                if value < 270:
                    return 1, False
                self.win_interval = value
                return 0, False
            if offset == REG_SWAP_OFFSET:
                value = merge(self.swap_offset, 0x7FFF)
                if value > 28800:
                    return 1, False
                self.swap_offset = value
                return 0, False
            if offset == REG_LOADING:
                self.loading = merge(self.loading)
                return 0, False
            return 1, False

        b = unit
        beam = self.beams[b]
        if offset in (B_STATUS, B_LIVE_SCALE, B_LIVE_TTD_LO, B_LIVE_TTD_HI) or \
                B_LIVE_W <= offset < B_CFG_QW:
            return 1, False
        if offset == B_CTRL:
            value = merge(beam.enable | beam.adaptive << 1, 0x3)
            adaptive = value >> 1 & 1
            if adaptive and not beam.adaptive and not beam.committed.ttd_equal():
                return 1, False
            if adaptive and not beam.adaptive and beam.armed:
                beam.armed = False
                beam.cancel_cycle = cycle
                self.status[INT_ARM_CANCEL[b]].event(cycle + ARM_CANCEL_FROM, cycle)
                self.cover["arm_cancel"] += 1
            if (value & 1) != beam.enable and self.position > 0:
                self.cover["enable_mid_stream"] += 1
            beam.enable = value & 1
            beam.adaptive = adaptive
            beam.engine_owned |= bool(adaptive) and self.engine_used
            return 0, False
        if offset == B_ARM_HI:
            beam.arm_hi = merge(beam.arm_hi, 0xFFFF)
            return 0, False
        if offset == B_ARM_LO:
            if strb == 0:
                return 0, False
            if beam.adaptive:
                self.cover["arm_refused"] += 1
            if not full or beam.adaptive:
                return 1, False
            if beam.armed:
                self.cover["rearm_pending"] += 1
            if beam.swaps and beam.swaps[-1] == cycle - 1:
                self.cover["arm_in_swap_cycle"] += 1
            beam.arm_index = (beam.arm_hi << 32 | data) & CNT_MASK
            beam.arm_read = data
            beam.armed = True
            return 0, False
        if offset in (B_SHADOW_SCALE, B_SHADOW_TTD_LO, B_SHADOW_TTD_HI) or \
                B_SHADOW_W <= offset < B_LIVE_W:
            if beam.adaptive:
                self.cover["shadow_write_refused"] += 1
                return 1, False
            if strb == 0:
                return 0, False
            if beam.swaps and beam.swaps[-1] == cycle - 1:
                self.cover["shadow_write_going_live"] += 1
            if beam.swaps and beam.swaps[-1] + SHADOW_HOLD == cycle:
                self.cover["shadow_write_held"] += 1
            early = [c for c in beam.swaps[-4:] if c + 2 <= cycle < c + SHADOW_HOLD]
            self.check(not early, f"beam {b} shadow write at 0x{addr:04x} taken in cycle "
                       f"{cycle}, before cycle {early[0] + SHADOW_HOLD if early else 0} "
                       f"(swap beat in cycle {early[0] if early else 0})")
            bank = beam.banks[self.shadow_target(beam, cycle)]
            if offset == B_SHADOW_SCALE:
                value = merge(bank.scale_word(), SCALE_MASK)
                bank.exponent = value & 0x3F
                bank.shift = value >> 8 & 0x3F
            elif offset in (B_SHADOW_TTD_LO, B_SHADOW_TTD_HI):
                high = offset == B_SHADOW_TTD_HI
                value = merge(bank.ttd_word(high))
                for e in range(8):
                    bank.ttd[8 * high + e] = value >> (4 * e) & 0xF
            else:
                i = (offset - B_SHADOW_W) // 4
                bank.weights[i] = merge(bank.weights[i])
            return 0, False

        # pending configuration
        busy = self.commit_busy(beam, cycle)
        busy_open = busy is None
        busy_sure = busy == 1
        if offset == B_CFG_COMMIT:
            if strb == 0:
                return 0, False
            if not full:
                return 1, False
            if not data & 1:
                return 0, busy_open
            if busy_sure:
                return 1, False
            if not beam.pending.ttd_equal():
                self.cover["commit_refused"] += 1
                return 1, busy_open
            self.cover["commit_accepted"] += 1
            if busy_open or self.engine_used:
                # the commit point is not modelled while the engine runs
                beam.commit_cycle = cycle
                beam.commit_start = None
                return 0, True
            # With the engine idle the copy starts in the next cycle, but not
            # before the clear after reset has ended.
            beam.committed = beam.pending.copy()
            beam.commit_cycle = cycle
            beam.commit_start = max(cycle + 1, self.release_cycle + RAM_CLEAR)
            self.status[INT_COMMIT[b]].event(beam.commit_start + COPY_LENGTH + COMMIT_FROM, cycle)
            return 0, False
        ram = offset >= B_CFG_QW
        if ram:
            if strb == 0:
                return 0, busy_open
            if not full:
                return 1, busy_open
        if busy_sure and strb != 0:
            return 1, False
        pending = beam.pending
        if offset == B_CFG_K:
            value = merge(pending.k, 0x7)
            if not 1 <= value <= 4:
                return 1, busy_open
            pending.k = value
        elif offset == B_CFG_SCALE:
            pending.scale = merge(pending.scale, SCALE_MASK)
        elif offset in (B_CFG_TTD_LO, B_CFG_TTD_HI):
            high = offset == B_CFG_TTD_HI
            pending.ttd[high] = merge(pending.ttd[high])
        elif B_CFG_F <= offset < B_CFG_F + 16:
            j = (offset - B_CFG_F) // 4
            pending.f[j] = merge(pending.f[j])
        elif B_CFG_QW <= offset < B_CFG_C:
            pending.qw[(offset - B_CFG_QW) // 4] = data
        else:
            pending.c[(offset - B_CFG_C) // 4] = data
        return 0, busy_open

    def commit_busy(self, beam, cycle):
        """COMMIT_BUSY as a read in cycle sees it, None while the engine decides the copy.

        It reads 1 from the cycle after the commit up to the cycle in which the
        commit takes effect, COPY_LENGTH cycles after its copy starts.
        """
        if beam.commit_cycle is None:
            return 0
        if beam.commit_start is None:
            return None
        return int(beam.commit_cycle < cycle <= beam.commit_start + COPY_LENGTH)

    def observe_read(self, addr, rdata):
        """Close an open commit once the host has seen it finish."""
        kind, unit, offset = self.decode(addr)
        if kind == "beam" and offset == B_STATUS and not rdata >> 3 & 1:
            beam = self.beams[unit]
            if beam.commit_cycle is not None and beam.commit_start is None:
                beam.committed = beam.pending.copy()
                beam.commit_cycle = None

    # APB TIMING
    def shadow_held(self, beam, cycle):
        return any(s + HOLD_FROM <= cycle < s + SHADOW_HOLD for s in beam.swaps[-4:])

    def taken_range(self, access, err, err_open):
        """First and last cycle in which the access may be taken, and its class.

        The port opens in the second cycle out of reset, so every rule starts
        from that cycle for an access whose first access cycle is the first one.
        """
        first = max(access["first"], self.release_cycle + 1)
        kind, unit, offset = decode(access["addr"])
        beam = self.beams[unit] if kind == "beam" else None
        clear_end = self.release_cycle + RAM_CLEAR
        if access["write"]:
            if err and not err_open:
                return first, first, "register"
            if beam is not None and is_shadow(offset) and access["strb"]:
                taken = first
                while self.shadow_held(beam, taken):
                    taken += 1
                return taken, taken, "shadow"
            if beam is not None and is_ram(offset):
                taken = max(first, clear_end)
                return (first if err_open else taken), taken, "ram_write"
            return first, first, "register"
        if beam is not None and is_ram(offset):
            taken = max(first, clear_end)
            last = taken
            if beam.commit_cycle is not None:
                # The copy start of a commit is not modelled once the engine has
                # run, but a read waits for one copy at most.
                start = beam.commit_start
                if start is None:
                    last = taken + COPY_LENGTH + 1
                elif start <= taken <= start + COPY_LENGTH:
                    taken = last = start + COPY_LENGTH + 1
            return taken, last, "ram_read"
        return first, first, "register"

    def check_timing(self, cycle, access, err, err_open):
        first_ok, last_ok, kind = self.taken_range(access, err, err_open)
        lag = access["done"] - cycle
        waits = access["done"] - access["first"]
        opening = access["first"] == self.release_cycle
        if opening:
            self.cover["access_first_cycle"] += 1
        if kind == "register" and not access["write"]:
            kind = "read" if lag == 2 else "register"
        self.figure(f"apb_wait_{kind}", waits)
        where = "at once" if first_ok == last_ok == access["first"] else \
            f"in cycle {first_ok}" if first_ok == last_ok else f"in cycles {first_ok} to {last_ok}"
        self.check(first_ok <= cycle <= last_ok and waits <= WAITS_MAX.get(kind, 2) + opening,
                   f"{'write' if access['write'] else 'read'} 0x{access['addr']:04x} "
                   f"(first access cycle {access['first']}) taken in cycle {cycle} and completed "
                   f"in cycle {access['done']} after {waits} wait states, expected to be taken "
                   f"{where} and to complete {lag} cycle{'s' if lag > 1 else ''} later")
        if kind in ("ram_write", "ram_read") and first_ok > access["first"]:
            self.cover["ram_access_held"] += 1

    def check_irq(self, cycle, access):
        irq_value, irq_open = self.int_expect(cycle)
        irq_expect = int(bool(irq_value & self.int_enable))
        irq_open = bool(irq_open & self.int_enable & ~irq_value) and not irq_expect
        self.check(irq_open or access["irq"] == irq_expect,
                   f"irq in cycle {cycle}: expected {irq_expect}, seen {access['irq']}")

    def apb(self, cycle, access):
        """Apply an access in the cycle it is taken."""
        addr = access["addr"]
        if access["write"]:
            err, err_open = self.write(cycle, addr, access["wdata"], access["strb"], access["prot"])
            self.check(err_open or access["err"] == err,
                       f"write 0x{addr:04x} = 0x{access['wdata']:08x} strb {access['strb']:x} "
                       f"prot {access['prot']} in cycle {cycle}: expected pslverr {err}, "
                       f"seen {access['err']}")
            self.check_timing(cycle, access, err, err_open)
            return
        self.check_timing(cycle, access, 0, False)
        err, value, open_mask, note = self.read(cycle, addr)
        seen = access["rdata"]
        if note == "counter":
            # the index of a beat in the cycle before the read is taken
            choices = self.counter_history[-4:]
            match = [d for d, v in enumerate(reversed(choices)) if v & 0xFFFFFFFF == seen]
            wanted = choices[-2] if len(choices) > 1 else choices[-1]
            self.check(access["err"] == 0 and wanted & 0xFFFFFFFF == seen,
                       f"read COUNTER_LO taken in cycle {cycle}: expected 0x"
                       f"{wanted & 0xFFFFFFFF:08x} (counters of the cycles before: "
                       f"{[hex(v & 0xFFFFFFFF) for v in choices]}), seen 0x{seen:08x}")
            if match:
                self.figure("counter_read_lag", match[0])
            self.counter_latch = wanted >> 32
            return
        if open_mask == 0xFFFFFFFF and note:
            self.unchecked += 1
            self.check(access["err"] == err,
                       f"read 0x{addr:04x} in cycle {cycle}: expected pslverr {err}, "
                       f"seen {access['err']}")
            return
        if err:
            value = 0
        ok = access["err"] == err and (seen & ~open_mask) == (value & ~open_mask)
        self.check(ok, f"read 0x{addr:04x} in cycle {cycle}: expected pslverr {err} data "
                   f"0x{value:08x} (open bits 0x{open_mask:08x}), seen pslverr {access['err']} "
                   f"data 0x{seen:08x}")
        if ok:
            self.observe_read(addr, seen)

    # RUN
    def run_log(self):
        log = self.log
        for message in log.errors:
            self.check(False, f"testbench: {message}")
        if log.end is None:
            return
        in_reset = self.reset_cycles()
        first_after_reset(log, in_reset)
        expected = ([], [])
        pending = []
        was_reset = True
        resets = 0
        for cycle in range(log.end + 1):
            if in_reset[cycle]:
                if not was_reset:
                    resets += 1
                was_reset = True
                if cycle in log.apb:
                    self.check(False, f"APB access completed in cycle {cycle} while in reset")
                if cycle in log.taken:
                    self.check(False, f"APB access taken in cycle {cycle} while in reset")
                if self.flight or pending or any(e[0] + LATENCY >= cycle for b in range(NUM_BEAM)
                                                 for e in expected[b]):
                    self.cover["reset_in_traffic"] += 1
                pending = []
                self.reset_state()
                for b in range(NUM_BEAM):
                    expected[b][:] = [e for e in expected[b] if e[0] + LATENCY < cycle]
                self.counter_history.append(self.counter)
                continue
            if was_reset:
                self.figure("reset_release", cycle)
                self.release_cycle = cycle
                was_reset = False
                if log.lanes.get(cycle, (0, 0))[0] == 0xFFFF:
                    self.cover["beat_first_cycle"] += 1
            self.counter_history.append(self.counter)
            if cycle in log.apb:
                self.check_irq(cycle, log.apb[cycle])
            if cycle in log.taken:
                self.apb(cycle, log.taken[cycle])
            for beat in pending:
                self.form(beat)
                for b in range(NUM_BEAM):
                    if beat["out"][b] is not None:
                        expected[b].append((beat["cycle"], beat))
            pending = []
            if cycle in log.lanes:
                valid, data = log.lanes[cycle]
                if valid == 0xFFFF:
                    self.take_beat(cycle, data)
                    pending = self.flight
                    self.flight = []
                elif valid:
                    self.status[INT_LANE_MISMATCH].event(cycle + MISMATCH_FROM, cycle)
                    self.cover["partial_beat"] += 1
            elif self.position > 0:
                self.cover["gap"] += 1
        self.figure("resets", resets)
        for b in range(NUM_BEAM):
            self.compare_beam(b, [e for e in expected[b] if e[0] + LATENCY <= log.end])

    def compare_beam(self, b, expected):
        seen = self.log.outs[b]
        wanted = {}
        for cycle, beat in expected:
            wanted[cycle + LATENCY] = beat
            if cycle + LATENCY not in seen:
                self.check(False, f"beam {b}: no output in cycle {cycle + LATENCY} for the beat "
                           f"from cycle {cycle} (positions {beat['position']}, "
                           f"{beat['position'] + 1})")
                continue
            tdata, tuser = seen[cycle + LATENCY]
            ok = (tdata, tuser) == beat["out"][b]
            self.check(ok, self.output_case(b, beat, cycle + LATENCY, tdata, tuser))
        extra = sorted(c for c in seen if c not in wanted)
        for cycle in extra:
            self.check(False, f"beam {b}: output in cycle {cycle} that no beat explains")

        # measured latency pairs the n-th expected beat with the n-th output
        latencies = {}
        for (cycle, _), out_cycle in zip(expected, sorted(seen)):
            latency = out_cycle - cycle
            latencies[latency] = latencies.get(latency, 0) + 1
        self.figure(f"beam{b}_beats", len(seen))
        self.figure(f"beam{b}_latency", ",".join(f"{k}x{v}" for k, v in sorted(latencies.items())))

    def output_case(self, b, beat, out_cycle, tdata, tuser):
        exp_tdata, exp_tuser = beat["out"][b]
        bank = self.beams[b].banks
        return (f"beam {b} beat from cycle {beat['cycle']} (positions {beat['position']}, "
                f"{beat['position'] + 1}, index {beat['index']}, tags {beat['tags'][b]}) seen in "
                f"cycle {out_cycle}: expected tdata {exp_tdata:016x} tuser {exp_tuser:x} in cycle "
                f"{beat['cycle'] + LATENCY}, seen tdata {tdata:016x} tuser {tuser:x}"
                f" [final shifts {bank[0].shift - s6(bank[0].exponent)}, "
                f"{bank[1].shift - s6(bank[1].exponent)}]")

    def summary(self):
        lines = []
        for key, values in self.figures.items():
            if key.startswith("apb_wait_"):
                lines.append(f"apb wait states, {key[9:].replace('_', ' ')}: {min(values)} to "
                             f"{max(values)}, accesses {len(values)}")
            elif key == "counter_read_lag":
                lines.append(f"counter read lag (clocks): {sorted(set(values))}")
            elif key == "reset_release":
                continue
            else:
                shown = values if len(values) <= 8 else values[:4] + ["..."] + values[-2:]
                lines.append(f"{key}: {' '.join(str(v) for v in shown)}")
        if self.unchecked:
            lines.append(f"reads not modelled (response only): {self.unchecked}")
        hit = [name for name in COVER_POINTS if self.cover[name]]
        lines.append(f"cover points hit: {' '.join(hit) if hit else 'none'}")
        return lines
