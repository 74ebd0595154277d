#!/usr/bin/env python3
import argparse
import os
import sys
import traceback
from collections import Counter

# One BLAS thread, as in the adaptive check that runs beside this one
os.environ["OPENBLAS_NUM_THREADS"] = "1"

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

from ayb_model.stream import COVER_POINTS, StreamModel, parse_log  # noqa: E402


def check(path, verbose, cover):
    log = parse_log(path)
    model = StreamModel(log)
    model.run_log()
    cover.update(model.cover)
    status = "PASS" if model.failed == 0 and model.passed > 0 else "FAIL"
    print(f"{status} {log.test} seed {log.seed}: {model.passed} passed, {model.failed} failed")
    if model.passed == 0:
        print("    nothing was compared")
    for line in log.measured:
        print(f"    measured {line}")
    if verbose or status == "FAIL":
        for line in model.summary():
            print(f"    {line}")
    for case in model.cases:
        print(f"    MISMATCH {case}")
    return status == "PASS"


def main():
    parser = argparse.ArgumentParser(description="Check top-level port logs with the streaming model.")
    parser.add_argument("logs", nargs="+")
    parser.add_argument("-v", "--verbose", action="store_true")
    args = parser.parse_args()
    results = []
    cover = Counter()
    for path in args.logs:
        try:
            results.append(check(path, args.verbose, cover))
        except Exception as error:  # any model crash fails the test
            traceback.print_exc()
            print(f"FAIL {path}: model crashed ({error})")
            results.append(False)
    missed = [name for name in COVER_POINTS if not cover[name]]
    print(f"{sum(results)} tests passed, {len(results) - sum(results)} failed")
    print(f"cover points hit {len(COVER_POINTS) - len(missed)} of {len(COVER_POINTS)}"
          + (f", missed: {' '.join(missed)}" if missed else ""))
    return 0 if all(results) else 1


if __name__ == "__main__":
    sys.exit(main())
