#!/usr/bin/env python3
"""Measure the simulator's compile time and run rate on one testbench."""

import argparse
import os
import re
import sys

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402


def timed_run(files, top, transfers, out_dir):
    test = run_tests.Test("speed_%d" % transfers, files, top,
                          "+test=traffic +transfers=%d +max_cycles=100000000" % transfers,
                          "1", "900", "")
    result = run_tests.run_test(test, ".", out_dir)
    if not result.passed:
        sys.exit("run failed: %s (%s)" % (result.reason, result.log))
    with open(result.log) as log:
        cycles = int(re.search(r"cycles (\d+)", log.read()).group(1))
    return result.seconds, cycles


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", required=True)
    parser.add_argument("--top", required=True)
    parser.add_argument("--transfers", type=int, default=400000)
    options = parser.parse_args()

    out_dir = os.path.join("build", "sim-speed")
    short_time, short_cycles = timed_run(options.files, options.top, 10, out_dir)
    long_time, long_cycles = timed_run(options.files, options.top, options.transfers, out_dir)
    rate = (long_cycles - short_cycles) / max(long_time - short_time, 1e-3)
    print("compile and start: %.2f s (a run of %d cycles)" % (short_time, short_cycles))
    print("run: %d cycles in %.2f s, %.0f cycles per second" % (long_cycles, long_time, rate))
    return 0


if __name__ == "__main__":
    sys.exit(main())
