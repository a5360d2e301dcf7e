#!/usr/bin/env python3
"""Run the CI steps in lanes side by side and print each step's output when it ends."""

import argparse
import os
import subprocess
import sys
import threading
import time

PRINT_LOCK = threading.Lock()


def run_step(make, step, nice, settings, log_dir, began):
    """Run one make step into its own log. Returns (passed, wall seconds, processor seconds)."""
    log_path = os.path.join(log_dir, "%s.log" % step)
    command = [make, "--no-print-directory", step] + settings
    if nice:
        command = ["nice", "-n", str(nice)] + command
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL)
        _, status, usage = os.wait4(process.pid, 0)
    code = process.returncode = os.waitstatus_to_exitcode(status)
    seconds = time.time() - start
    cpu = usage.ru_utime + usage.ru_stime
    with PRINT_LOCK:
        print("== make %s (from %.0f s to %.0f s, %.0f s of processor time)" % (
            " ".join([step] + settings), start - began, time.time() - began, cpu))
        with open(log_path, errors="replace") as log:
            sys.stdout.write(log.read())
        if code != 0:
            print("make %s exited with %d" % (step, code))
        sys.stdout.flush()
    return code == 0, seconds, cpu


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--steps", required=True, help="every step that CI must run")
    parser.add_argument("--lanes", required=True,
                        help="lanes separated by commas, each a niceness, the steps it runs "
                             "one after another, and make settings (JOBS=4) for them")
    parser.add_argument("--make", default="make")
    parser.add_argument("--out", default=os.path.join("build", "ci"))
    options = parser.parse_args()

    # Every step in exactly one lane
    wanted = options.steps.split()
    lanes = []
    for words in [lane.split() for lane in options.lanes.split(",") if lane.strip()]:
        lanes.append((words[0], [w for w in words[1:] if "=" not in w],
                      [w for w in words[1:] if "=" in w]))
    placed = [step for _, steps, _ in lanes for step in steps]
    problems = []
    for step in wanted:
        if placed.count(step) != 1:
            problems.append("step %s is in %d lanes" % (step, placed.count(step)))
    for step in sorted(set(placed) - set(wanted)):
        problems.append("lane step %s is not a CI step" % step)
    for nice, steps, settings in lanes:
        if not nice.lstrip("-").isdigit():
            problems.append("lane '%s' does not start with a niceness" % " ".join(
                [nice] + steps + settings))
    if problems:
        for problem in problems:
            print("FAIL   %s" % problem)
        print("0 passed, %d failed" % len(problems))
        return 1

    os.makedirs(options.out, exist_ok=True)
    began = time.time()
    outcomes = {}

    def run_lane(lane):
        nice, steps, settings = lane
        for step in steps:
            outcomes[step] = run_step(options.make, step, int(nice), settings, options.out, began)

    threads = [threading.Thread(target=run_lane, args=(lane,)) for lane in lanes]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()

    print("== ci")
    passed = failed = 0
    for step in wanted:
        ok, seconds, cpu = outcomes[step]
        print("%-9s %s  %5.0f s, %6.0f s of processor time" % (
            step + ":", "PASS" if ok else "FAIL", seconds, cpu))
        passed += ok
        failed += not ok
    print("wall time %.0f s" % (time.time() - began))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
