#!/usr/bin/env python3
"""Run the lint or elaboration checks on each shipped build."""

import argparse
import os
import re
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import job_pool  # noqa: E402


# Processor seconds of each check, by its log
PROCESSOR = {}


def check(tool, top, file_list, root, out_dir):
    """Run one tool on one build. Returns (passed, note)."""
    log_path = os.path.join(out_dir, "%s-%s.log" % (tool, top))
    if not os.path.isfile(os.path.join(root, file_list)):
        return False, "missing file list %s" % file_list
    template = os.environ.get("CHECK_%s_CMD" % tool.upper(), "")
    fail_regex = os.environ.get("CHECK_%s_FAIL" % tool.upper(), "")
    if not template:
        return False, "no command for %s" % tool
    command = template.replace("{root}", os.path.abspath(root))
    command = command.replace("{files}", os.path.abspath(os.path.join(root, file_list)))
    command = command.replace("{top}", top)
    with open(log_path, "w") as log:
        log.write("$ %s\n" % command)
        log.flush()
        process = subprocess.Popen(command, shell=True, cwd=root, stdout=log,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                                   executable="/bin/bash")
        _, status, usage = os.wait4(process.pid, 0)
        code = process.returncode = os.waitstatus_to_exitcode(status)
        PROCESSOR[log_path] = usage.ru_utime + usage.ru_stime
    with open(log_path, errors="replace") as log:
        lines = log.read().splitlines()[1:]
    hits = [line for line in lines if fail_regex and re.search(fail_regex, line)]
    where = os.path.relpath(log_path)
    if code != 0 or hits:
        first = hits[0].strip()[:110] if hits else "exit %d" % code
        return False, "%d findings, first: %s (%s)" % (len(hits), first, where)
    return True, where


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--step", required=True)
    parser.add_argument("--tools", required=True, help="names of the CHECK_<TOOL>_CMD settings")
    parser.add_argument("--builds", required=True, help="top:file_list pairs")
    parser.add_argument("--root", default=".")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    options = parser.parse_args()

    out_dir = os.path.join(options.root, "build", options.step)
    os.makedirs(out_dir, exist_ok=True)
    jobs = []
    for build in options.builds.split():
        top, _, file_list = build.partition(":")
        for tool in options.tools.split():
            jobs.append((tool, top, file_list))

    times = job_pool.read_table()
    began = time.time()
    records = []

    def timed(tool, top, file_list):
        start = time.time()
        result = check(tool, top, file_list, options.root, out_dir)
        log_path = os.path.join(out_dir, "%s-%s.log" % (tool, top))
        records.append(job_pool.Times("%s-%s" % (tool, top), start, time.time() - start,
                                      PROCESSOR.get(log_path, 0.0)))
        return result

    # Checks have no time-out, so one not measured yet counts as a few minutes
    planned = [job_pool.Job("%s-%s" % (tool, top), lambda job=(tool, top, file_list): timed(*job),
                            job_pool.estimate(times, options.step, "%s-%s" % (tool, top), 600))
               for tool, top, file_list in jobs]
    results = job_pool.run_jobs(planned, options.jobs)
    job_pool.write_times(os.path.join(out_dir, "times.tsv"), records, began)

    passed = failed = 0
    for (tool, top, _), (ok, note) in zip(jobs, results):
        print("%-5s %-10s %-14s %s" % ("PASS" if ok else "FAIL", tool, top, note))
        passed += ok
        failed += not ok
    if not jobs:
        print("FAIL  no builds given")
        failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
