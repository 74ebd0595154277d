#!/usr/bin/env python3
"""Runs top-level tests in parallel and checks their port logs with the model."""
import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

MODEL = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "model")

# The checkers run one BLAS thread each, because the runner already keeps every
# core busy and each idle OpenBLAS thread spins on a core of its own.
CHECK_ENV = dict(os.environ)
for variable in ("OPENBLAS_NUM_THREADS", "OMP_NUM_THREADS"):
    CHECK_ENV.setdefault(variable, "1")


def simulate(args, entry):
    name, seed = entry.split(":")
    log = os.path.join(args.out, f"{name}_{seed}.log")
    out = os.path.join(args.out, f"{name}_{seed}.out")
    if os.path.exists(log):
        os.remove(log)
    command = [args.bin, f"+TEST={name}", f"+SEED={seed}", f"+LOG={log}",
               "+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if args.adapt_dir:
        command.append(f"+ADAPT_DIR={os.path.join(args.adapt_dir, f'seed{seed}')}")
    command += args.run_args.format(name=name, seed=seed).split()
    try:
        with open(out, "w") as handle:
            code = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT,
                                  timeout=args.timeout).returncode
        error = None if code == 0 else f"simulation ended with code {code}"
    except subprocess.TimeoutExpired:
        error = f"simulation still running after {args.timeout} s"
    if error:
        with open(out) as handle:
            lines = [line.rstrip() for line in handle
                     if re.search(r"Error|ERROR|Assertion|Fatal", line)][:5]
        error = "\n".join([error] + [f"    {line}" for line in lines])
    return name, seed, log, error


def read_seconds(paths):
    """Seconds of each name:seed from the given tables, a later table overriding an earlier one."""
    seconds = {}
    for path in paths:
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            for line in handle:
                fields = line.split()
                if len(fields) == 2 and not line.startswith("#"):
                    seconds[fields[0]] = float(fields[1])
    return seconds


def check(script, logs, verbose, jobs=1):
    command = [sys.executable, os.path.join(MODEL, script)] + (["-v"] if verbose else []) \
        + ([f"--jobs={jobs}"] if jobs > 1 else []) + logs
    result = subprocess.run(command, capture_output=True, text=True, env=CHECK_ENV)
    return result.returncode == 0, result.stdout + result.stderr


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--bin", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--run-args", default="", help="extra plusargs, {name} and {seed} expand")
    parser.add_argument("--adapt-dir", default="")
    parser.add_argument("--check-each", action="store_true",
                        help="check every streaming log alone as soon as its simulation ends")
    parser.add_argument("--drop-passed", action="store_true",
                        help="delete the port log of every run checked alone that passes")
    parser.add_argument("--seconds", action="append", default=[],
                        help="table of name:seed and seconds that orders the runs, longest first")
    parser.add_argument("--record-seconds", default="", help="file that takes this run's seconds")
    parser.add_argument("-v", "--verbose", action="store_true")
    parser.add_argument("tests", nargs="+", help="name:seed")
    args = parser.parse_args()

    # SIMULATIONS AND MODEL CHECKS
    # An adaptive test is checked as soon as its own simulation ends. The
    # streaming checker takes every streaming log at once, so that it can count
    # the test plan's cover points over the whole set, and runs once those
    # simulations are done. With --check-each a streaming log is checked alone
    # as well, so the cover points are no longer counted over the set.
    stream_entries = [entry for entry in args.tests if not entry.startswith("adapt_")]
    alone_entries = [entry for entry in args.tests if entry.startswith("adapt_")]
    if args.check_each:
        alone_entries = stream_entries + alone_entries
        stream_entries = []

    # The streaming runs start first, because their logs are checked together once
    # the last of them has ended. Within each kind the longest runs start first, so
    # that no core waits on one long run at the end. A run missing from the tables
    # is taken as the longest, since a new test can be.
    known = read_seconds(args.seconds)
    elapsed = {}

    def simulate_timed(entry):
        start = time.monotonic()
        run = simulate(args, entry)
        elapsed[entry] = time.monotonic() - start
        return run

    def simulate_and_check(entry):
        start = time.monotonic()
        run = simulate(args, entry)
        script = "check_adaptive.py" if run[0].startswith("adapt_") else "check_stream.py"
        result = check(script, [run[2]], args.verbose)
        if args.drop_passed and result[0] and run[3] is None:
            os.remove(run[2])
        elapsed[entry] = time.monotonic() - start
        return run, result

    entries = [(entry, simulate_timed) for entry in stream_entries] \
        + [(entry, simulate_and_check) for entry in alone_entries]
    order = sorted(range(len(entries)), key=lambda index: (index >= len(stream_entries),
                                                           -known.get(entries[index][0], float("inf"))))
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        jobs = {index: pool.submit(entries[index][1], entries[index][0]) for index in order}
        stream_jobs = [jobs[index] for index in range(len(stream_entries))]
        alone_jobs = [jobs[index] for index in range(len(stream_entries), len(entries))]
        stream = [job.result() for job in stream_jobs]
        stream_result = check("check_stream.py", [run[2] for run in stream],
                              args.verbose, args.jobs) if stream else None
        alone = [job.result() for job in alone_jobs]
    runs = stream + [run for run, _ in alone]

    failed = set()
    for name, seed, _, error in runs:
        if error:
            print(f"FAIL {name} seed {seed}: {error}")
            failed.add((name, seed))

    if stream_result:
        ok, text = stream_result
        print(text, end="")
        for name, seed, _, _ in stream:
            if re.search(rf"^PASS {re.escape(name)} seed {seed}:", text, re.M) is None:
                failed.add((name, seed))
        if not ok and not failed:
            failed.add(("check_stream", "-"))
    for (name, seed, _, _), (ok, text) in alone:
        print(text, end="")
        if not ok:
            failed.add((name, seed))

    if args.record_seconds:
        with open(args.record_seconds, "w") as handle:
            handle.write("# Generated by dv/tb/run_tests.py --record-seconds: wall seconds of each run.\n")
            for entry in sorted(elapsed, key=lambda entry: -elapsed[entry]):
                handle.write(f"{entry} {elapsed[entry]:.0f}\n")

    passed = len(runs) - len({(n, s) for n, s in failed if n != "check_stream"})
    print(f"top level: {passed} passed, {len(runs) - passed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
