#!/usr/bin/env python3
import sys

import numpy as np

SNAP_PERIOD = 64
WIN_SNAPS = 256
NUM_DOF = 64
NUM_MAC = 33
ACC_W = 48
READ_LATENCY = 2  # sol_cov_rd_en to cov_rd_valid, in clocks
LAST_PAIR_BUDGET = 144  # window-end beat on the ports to the last write-back
HANDOVER = 141  # window-end beat on the ports to the cycle before cov_win_ready rises
INTERVAL_RESET = 563
MASK32 = 0xFFFFFFFF


def mix32(a, b):
    """Beat hash shared with the testbench, on uint64 arrays."""
    x = ((a * 0x9E3779B1) & MASK32) ^ (((b + 0x7F4A7C15) & MASK32) * 0x85EBCA77 & MASK32)
    x ^= x >> 16
    x = (x * 0x7FEB352D) & MASK32
    x ^= x >> 15
    x = (x * 0x846CA68B) & MASK32
    x ^= x >> 16
    return x


def to_signed16(v):
    v = v.astype(np.int64)
    return np.where(v >= 0x8000, v - 0x10000, v)


def snapshots(beats, full):
    """Snapshot matrix (re, im), one row per beat."""
    beat = np.asarray(beats, dtype=np.uint64)[:, None]
    index = np.arange(NUM_DOF, dtype=np.uint64)[None, :]
    r = mix32(beat, index)
    sel = mix32(beat, index + np.uint64(NUM_DOF))
    re = r & 0xFFFF
    im = r >> 16
    re = np.where((sel & 0xF) == 0, np.where((sel >> 4) & 1, 0x8000, 0x7FFF), re)
    im = np.where(((sel >> 5) & 0x7) == 0, np.where((sel >> 8) & 1, 0x8000, 0x7FFF), im)
    fs = np.asarray(full, dtype=bool)[:, None]
    fs_re = np.where(np.arange(NUM_DOF) % 2 == 0, 0x8000, 0x7FFF)[None, :]
    re = np.where(fs, fs_re, re)
    im = np.where(fs, 0x8000, im)
    return to_signed16(re), to_signed16(im)


def covariance_rows(beats, full):
    """Row t, MAC s: R[t][t + s mod 64] of R = sum z z^H, as exact integers."""
    zr, zi = snapshots(beats, full)
    # z[t] conj(z[u]) = (a_t a_u + b_t b_u) + j (b_t a_u - a_t b_u)
    r_re = zr.T @ zr + zi.T @ zi
    r_im = zi.T @ zr - zr.T @ zi
    rows = np.zeros((NUM_DOF, NUM_MAC, 2), dtype=np.int64)
    for t in range(NUM_DOF):
        for s in range(NUM_MAC):
            if s == NUM_MAC - 1 and t >= NUM_DOF // 2:
                continue
            u = (t + s) % NUM_DOF
            rows[t, s, 0] = r_re[t, u]
            rows[t, s, 1] = r_im[t, u]
    return rows


def decode_row(text):
    word = int(text, 16)
    mask = (1 << ACC_W) - 1
    out = np.zeros((NUM_MAC, 2), dtype=np.int64)
    for s in range(NUM_MAC):
        for part in range(2):
            v = (word >> (2 * ACC_W * s + ACC_W * part)) & mask
            if v >> (ACC_W - 1):
                v -= 1 << ACC_W
            out[s, part] = v
    return out


def read_log(path):
    log = {
        "interval": {},
        "run": {},
        "single": set(),
        "abort": set(),
        "beat": {},
        "release": {},
        "ready": {},
        "rd": [],
        "start": [],
        "end": [],
        "late": [],
        "active": [],
        "reset": [],
        "unreset": [],
        "error": [],
        "done": None,
    }
    with open(path) as f:
        for number, line in enumerate(f, 1):
            w = line.split()
            if not w:
                continue
            key = w[0]
            if key == "V":
                log["beat"][int(w[1])] = (int(w[2]), int(w[3]), int(w[4]))
            elif key == "INTERVAL":
                log["interval"][int(w[1])] = int(w[2])
            elif key == "RUN":
                log["run"][int(w[1])] = int(w[2])
            elif key == "SINGLE":
                log["single"].add(int(w[1]))
            elif key == "ABORT":
                log["abort"].add(int(w[1]))
            elif key == "RELEASE":
                log["release"][int(w[1])] = int(w[2])
            elif key == "READY":
                log["ready"][int(w[1])] = int(w[2])
            elif key == "RD":
                log["rd"].append((int(w[1]), int(w[2]), int(w[3]), int(w[4]), w[5]))
            elif key == "START":
                log["start"].append(int(w[1]))
            elif key == "END":
                log["end"].append((int(w[1]), int(w[2])))
            elif key == "LATE":
                log["late"].append(int(w[1]))
            elif key == "ACTIVE":
                log["active"].append((int(w[1]), int(w[2])))
            elif key == "RESET":
                log["reset"].append(int(w[1]))
            elif key == "UNRESET":
                log["unreset"].append(int(w[1]))
            elif key == "ERROR":
                log["error"].append(line.strip())
            elif key == "PRESET":
                pass
            elif key == "DONE":
                log["done"] = int(w[1])
            else:
                raise ValueError(f"{path}:{number}: unparsed line: {line.strip()}")
    return log


def reset_cycles(log):
    cycles = set()
    if len(log["reset"]) != len(log["unreset"]):
        raise ValueError("reset and release lines do not pair up")
    for low, high in zip(log["reset"], log["unreset"]):
        if high <= low:
            raise ValueError(f"reset at {low} released at {high}")
        cycles.update(range(low, high))
    return cycles


def replay(log, tally):
    """Window rules of the specification, cycle by cycle on the s1 beats.

    The logged READY events are matched against the window that waits for its
    read-out, so an unexpected or missing read-out is reported here.
    """
    in_reset = reset_cycles(log)
    run = 0
    run_prev = 0
    interval = INTERVAL_RESET
    pending = False
    late = False
    active = False
    hold = None  # window ended, read-out not yet released
    since = None  # index of the next valid beat since the last start beat
    current = None
    windows = []
    for k in range(log["done"] + 1):
        if k in in_reset:
            if k in log["beat"]:
                tally.check(False, f"cycle {k}: valid beat while in reset")
            if k in log["ready"]:
                tally.check(False, f"cycle {k}: read-out started while in reset")
            if current is not None:
                current["reset"] = k
            if hold is not None:
                hold["reset"] = k
            run = 0
            run_prev = 0
            interval = INTERVAL_RESET
            pending = False
            late = False
            active = False
            hold = None
            since = None
            current = None
            continue

        interval = log["interval"].get(k, interval)
        run = log["run"].get(k, run)
        beat = log["beat"].get(k)

        if k in log["ready"]:
            if hold is not None and "ready" not in hold:
                hold["ready"] = k
                hold["last_write_back"] = log["ready"][k]
            else:
                tally.check(False, f"cycle {k}: read-out started with no window waiting for it")

        if k in log["abort"]:
            pending = False
            late = False
            if current is not None:
                current["aborted"] = k
            if hold is not None:
                hold["aborted"] = k
            current = None
            active = False
            hold = None
            since = None
            run_prev = run
            continue

        request = pending
        if run and not run_prev:
            request = True
        if k in log["single"] and not run and not active and hold is None and not pending:
            request = True

        if beat is not None:
            number, count, full = beat
            index = since
            due = index is not None and run and index == interval * SNAP_PERIOD
            request = request or due
            busy = active or hold is not None
            if request and not busy:
                current = {
                    "start": k + 1,
                    "late": late,
                    "beats": [number],
                    "full": [full],
                }
                windows.append(current)
                active = True
                late = False
                pending = False
                since = 1
            else:
                if request:
                    late = True
                pending = request
                if due:
                    since = None
                elif since is not None:
                    since += 1
                if active and index % SNAP_PERIOD == 0:
                    current["beats"].append(number)
                    current["full"].append(full)
                    if index == (WIN_SNAPS - 1) * SNAP_PERIOD:
                        current["end"] = k + 1
                        current["end_index"] = count
                        active = False
                        hold = current
                        current = None
        else:
            pending = request

        if k in log["release"]:
            if hold is not None and "ready" in hold:
                hold["released"] = k
                hold = None
            else:
                tally.check(False, f"cycle {k}: release with no read-out in progress")
        run_prev = run
    return windows


class Tally:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print(f"FAIL {message}")


def main():
    if len(sys.argv) != 2:
        print("usage: cov_expect.py RUN_LOG")
        return 2
    tally = Tally()
    try:
        log = read_log(sys.argv[1])
    except (OSError, ValueError) as error:
        print(f"FAIL {error}")
        print("0 passed, 1 failed")
        return 1
    if log["done"] is None:
        print("FAIL the run log has no DONE line, the simulation did not finish")
        print("0 passed, 1 failed")
        return 1

    for line in log["error"]:
        tally.check(False, line)

    try:
        windows = replay(log, tally)
    except ValueError as error:
        print(f"FAIL {error}")
        print("0 passed, 1 failed")
        return 1
    ended = [w for w in windows if "end" in w]
    ready_cycles = sorted(log["ready"])
    by_ready = {w["ready"]: w for w in windows if "ready" in w}
    readout_windows = [by_ready.get(r) for r in ready_cycles]

    # EVENTS
    tally.check(log["start"] == [w["start"] for w in windows],
                f"window starts {log['start']} expected {[w['start'] for w in windows]}")
    expect_end = [(w["end"], w["end_index"]) for w in ended]
    tally.check(log["end"] == expect_end, f"window ends {log['end']} expected {expect_end}")
    expect_late = [w["start"] for w in windows if w["late"]]
    tally.check(log["late"] == expect_late, f"late starts {log['late']} expected {expect_late}")
    for w in ended:
        cut = "aborted" in w or "reset" in w
        if not cut:
            tally.check("ready" in w or log["done"] - w["end"] < LAST_PAIR_BUDGET,
                        f"window ending at {w['end']}: no read-out")

    # STATUS LEVEL
    expect_active = []
    for w in windows:
        expect_active.append((w["start"], 1))
        if "ready" in w:
            expect_active.append((w["ready"], 0))
        elif "aborted" in w:
            expect_active.append((w["aborted"] + 1, 0))
    tally.check(log["active"] == expect_active,
                f"window-active changes {log['active']} expected {expect_active}")

    # LAST PAIR
    # The end pulse is two cycles after the beat was on the ports. The sums
    # are handed over in the cycle after the last write-back.
    for n, w in enumerate(readout_windows):
        if w is None:
            continue
        # The end pulse is two cycles after the beat was on the ports, the
        # ready level one cycle after the hand-over.
        beat_cycle = w["end"] - 2
        finish = w["last_write_back"] - beat_cycle
        handover = (w["ready"] - 1) - beat_cycle
        print(f"read-out {n}: last pair written {finish} clocks and handed over {handover} "
              f"clocks after the window-end beat")
        tally.check(0 < finish <= LAST_PAIR_BUDGET,
                    f"read-out {n}: last pair written {finish} clocks after the window-end "
                    f"beat, budget {LAST_PAIR_BUDGET}")
        tally.check(handover == HANDOVER,
                    f"read-out {n}: sums handed over {handover} clocks after the window-end "
                    f"beat, expected {HANDOVER}")
        tally.check(w["ready"] > w["last_write_back"],
                    f"read-out {n}: ready at {w['ready']}, last write-back at "
                    f"{w['last_write_back']}")

    # SUMS
    expected = []
    for w in readout_windows:
        if w is None:
            expected.append(None)
            continue
        tally.check(len(w["beats"]) == WIN_SNAPS, f"window has {len(w['beats'])} snapshots")
        expected.append(covariance_rows(w["beats"], w["full"]))
    seen = {}
    for cycle, readout, row, latency, text in log["rd"]:
        tally.check(latency == READ_LATENCY,
                    f"cycle {cycle}: read latency {latency}, expected {READ_LATENCY}")
        if not 0 <= readout < len(expected) or expected[readout] is None:
            tally.check(False, f"cycle {cycle}: read-out {readout} has no finished window")
            continue
        got = decode_row(text)
        want = expected[readout][row]
        bad = [s for s in range(NUM_MAC) if not np.array_equal(got[s], want[s])]
        tally.check(not bad, f"read-out {readout} row {row}: entries {bad} differ, "
                    f"first got {got[bad[0]].tolist() if bad else ''} "
                    f"expected {want[bad[0]].tolist() if bad else ''}")
        seen[(readout, row)] = seen.get((readout, row), 0) + 1
    for n, w in enumerate(readout_windows):
        if w is None:
            continue
        rows = [seen.get((n, t), 0) for t in range(NUM_DOF)]
        if "released" in w:
            tally.check(all(c == 1 for c in rows), f"read-out {n}: rows not read exactly once")
        else:
            tally.check(all(c <= 1 for c in rows), f"read-out {n}: a row read twice")

    # SCENARIO
    # Each disturbance must have happened as intended and be followed by a
    # window whose read-out completed.
    def clean_after(cycle):
        return any(w["start"] > cycle and "released" in w for w in windows)

    def hit(name, cases):
        tally.check(bool(cases), f"scenario: no {name}")
        for cycle in cases:
            tally.check(clean_after(cycle), f"scenario: no complete window after the {name} "
                        f"at cycle {cycle}")

    def rows_before(w, cycle):
        n = ready_cycles.index(w["ready"])
        return sum(1 for c, r, *_ in log["rd"] if r == n and c <= cycle)

    hit("abort during a read-out",
        [w["aborted"] for w in windows
         if "ready" in w and "aborted" in w and rows_before(w, w["aborted"]) > 0])
    hit("abort during a last pass",
        [w["aborted"] for w in windows if "end" in w and "ready" not in w and "aborted" in w])
    hit("reset during accumulation",
        [w["reset"] for w in windows if "end" not in w and "reset" in w])
    hit("reset during a last pass",
        [w["reset"] for w in windows if "end" in w and "ready" not in w and "reset" in w])
    hit("reset during a read-out",
        [w["reset"] for w in windows if "ready" in w and "reset" in w])
    first_out = [w for w in windows if w["start"] - 1 in log["unreset"]]
    tally.check(len(first_out) == len(log["unreset"]),
                f"scenario: {len(first_out)} of {len(log['unreset'])} resets followed by a "
                f"window started in the first cycle out of reset")

    print(f"{tally.passed} passed, {tally.failed} failed")
    return 0 if tally.failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
