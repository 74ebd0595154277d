#!/usr/bin/env python3
import argparse
import multiprocessing
import os
import sys
import traceback
from collections import Counter

# One BLAS thread, as in the adaptive check that runs beside this one
os.environ["OPENBLAS_NUM_THREADS"] = "1"

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ayb_model.stream import COVER_POINTS, StreamModel, parse_log  # noqa: E402


def report(path, verbose):
    log = parse_log(path)
    model = StreamModel(log)
    model.run_log()
    # the engine hold is modelled by the adaptive checker only
    held = bool(log.holds)
    status = "PASS" if model.failed == 0 and model.passed > 0 and not held else "FAIL"
    lines = [f"{status} {log.test} seed {log.seed}: {model.passed} passed, {model.failed} failed"]
    if held:
        lines.append(f"    the log forces the engine hold in {len(log.holds)} cycles, which "
                     f"this model does not check")
    if model.passed == 0:
        lines.append("    nothing was compared")
    for line in log.measured:
        lines.append(f"    measured {line}")
    if verbose or status == "FAIL":
        for line in model.summary():
            lines.append(f"    {line}")
    for case in model.cases:
        lines.append(f"    MISMATCH {case}")
    return status == "PASS", lines, Counter(model.cover)


def check(path, verbose):
    """Return whether the log passed, its report lines and its cover points."""
    try:
        return report(path, verbose)
    except Exception as error:  # any model crash fails the test
        return False, [traceback.format_exc().rstrip(),
                       f"FAIL {path}: model crashed ({error})"], Counter()


def main():
    parser = argparse.ArgumentParser(description="Check top-level port logs with the streaming model.")
    parser.add_argument("logs", nargs="+")
    parser.add_argument("-v", "--verbose", action="store_true")
    parser.add_argument("-j", "--jobs", type=int, default=1, help="logs checked in parallel")
    args = parser.parse_args()
    tasks = [(path, args.verbose) for path in args.logs]
    if args.jobs > 1:
        with multiprocessing.Pool(min(args.jobs, len(tasks))) as pool:
            checked = pool.starmap(check, tasks)
    else:
        checked = [check(*task) for task in tasks]
    results = []
    cover = Counter()
    for ok, lines, counts in checked:
        print("\n".join(lines))
        results.append(ok)
        cover.update(counts)
    missed = [name for name in COVER_POINTS if not cover[name]]
    print(f"{sum(results)} tests passed, {len(results) - sum(results)} failed")
    print(f"cover points hit {len(COVER_POINTS) - len(missed)} of {len(COVER_POINTS)}"
          + (f", missed: {' '.join(missed)}" if missed else ""))
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
