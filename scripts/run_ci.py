#!/usr/bin/env python3
"""Run the CI steps side by side on one pool of cores and print each step's output when
it ends, then the step times and the longest jobs."""

import argparse
import os
import shutil
import subprocess
import sys
import tempfile
import threading
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import job_pool  # noqa: E402

PRINT_LOCK = threading.Lock()


def run_step(make, step, settings, log_dir, began):
    """Run one make step into its own log. Returns (passed, start, end, processor seconds)."""
    log_path = os.path.join(log_dir, "%s.log" % step)
    command = [make, "--no-print-directory", step] + settings
    start = time.time()
    with open(log_path, "w") as log:
        process = subprocess.Popen(command, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL)
        _, status, usage = os.wait4(process.pid, 0)
    code = process.returncode = os.waitstatus_to_exitcode(status)
    end = time.time()
    cpu = usage.ru_utime + usage.ru_stime
    with PRINT_LOCK:
        print("== make %s (from %.0f s to %.0f s, %.0f s of processor time)" % (
            " ".join([step] + settings), start - began, end - began, cpu))
        with open(log_path, errors="replace") as log:
            sys.stdout.write(log.read())
        if code != 0:
            print("make %s exited with %d" % (step, code))
        sys.stdout.flush()
    return code == 0, start - began, end - began, cpu


def read_times(path):
    """Rows of a step's times file as dictionaries, or None when it is missing or broken."""
    if not os.path.exists(path):
        return None
    rows = []
    with open(path) as table:
        header = table.readline().rstrip("\n").split("\t")
        for line in table:
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(header):
                return None
            rows.append(dict(zip(header, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--steps", required=True, help="every step that CI must run")
    parser.add_argument("--slots", type=int, required=True,
                        help="jobs that run at once, over all the steps")
    parser.add_argument("--settings", default="", help="make settings for every step")
    parser.add_argument("--times", required=True,
                        help="step=file pairs, the job times each step writes")
    parser.add_argument("--make", default="make")
    parser.add_argument("--out", default=os.path.join("build", "ci"))
    options = parser.parse_args()

    steps = options.steps.split()
    settings = options.settings.split()
    times_files = dict(pair.split("=", 1) for pair in options.times.split())
    problems = ["no times file named for step %s" % step for step in steps
                if step not in times_files]
    if options.slots < 1:
        problems.append("no slots")
    if problems:
        for problem in problems:
            print("FAIL   %s" % problem)
        print("0 passed, %d failed" % len(problems))
        return 1

    # Times left by an earlier run would pass for this one's
    for step in steps:
        if os.path.exists(times_files[step]):
            os.unlink(times_files[step])
    os.makedirs(options.out, exist_ok=True)

    # The socket lives in a short temporary path, because socket paths are limited to
    # about a hundred characters and the tree may sit deep
    pool_dir = tempfile.mkdtemp(prefix="ci-pool-")
    pool = job_pool.Pool(os.path.join(pool_dir, "socket"), options.slots)
    os.environ[job_pool.POOL_ENV] = pool.path
    began = time.time()
    outcomes = {}

    def run(step):
        outcomes[step] = run_step(options.make, step, settings, options.out, began)

    threads = [threading.Thread(target=run, args=(step,)) for step in steps]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    wall = time.time() - began
    pool.close()
    shutil.rmtree(pool_dir, ignore_errors=True)

    # Job times of the whole run, on the run's clock
    jobs = []
    missing = []
    for step in steps:
        rows = read_times(times_files[step])
        if rows is None:
            missing.append(step)
            continue
        for row in rows:
            row["step"] = step
            row["start"] = "%.1f" % (float(row["start"]) + outcomes[step][1])
            jobs.append(row)
    columns = ["step", "job", "start", "wall", "cpu", "after"]
    with open(os.path.join(options.out, "times.tsv"), "w") as table:
        table.write("\t".join(columns) + "\n")
        for row in sorted(jobs, key=lambda row: float(row["start"])):
            table.write("\t".join(row.get(column, "") for column in columns) + "\n")

    print("== ci")
    print("%-9s %-6s %6s %6s %6s %10s %5s" % ("step", "result", "start", "end", "wall",
                                             "processor", "jobs"))
    passed = failed = 0
    total_cpu = 0.0
    with open(os.path.join(options.out, "steps.tsv"), "w") as table:
        table.write("step\tresult\tstart\tend\twall\tcpu\tjobs\n")
        for step in steps:
            ok, start, end, cpu = outcomes[step]
            count = sum(1 for row in jobs if row["step"] == step)
            word = "PASS" if ok else "FAIL"
            print("%-9s %-6s %6.0f %6.0f %6.0f %10.0f %5d" % (
                step, word, start, end, end - start, cpu, count))
            table.write("%s\t%s\t%.0f\t%.0f\t%.0f\t%.0f\t%d\n" % (
                step, word, start, end, end - start, cpu, count))
            passed += ok
            failed += not ok
            total_cpu += cpu
    longest = sorted(jobs, key=lambda row: -float(row["wall"]))[:5]
    print("longest jobs: %s" % ", ".join("%s %s %.0f s" % (
        row["step"], row["job"], float(row["wall"])) for row in longest))
    print("wall time %.0f s, %.0f s of processor time, %d slots busy %.0f%% of the run "
          "(at most %d at once)" % (wall, total_cpu, options.slots,
                                     100.0 * pool.busy_seconds / (options.slots * wall),
                                     pool.peak))
    for step in missing:
        print("FAIL   no job times from %s in %s" % (step, times_files[step]))
        failed += 1
    print("job times in %s" % os.path.join(options.out, "times.tsv"))
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
