#!/usr/bin/env python3
"""Run the lint or elaboration checks on each shipped build."""

import argparse
import os
import re
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor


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
        code = subprocess.call(command, shell=True, cwd=root, stdout=log,
                               stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL,
                               executable="/bin/bash")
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

    with ThreadPoolExecutor(max_workers=max(options.jobs, 1)) as pool:
        results = list(pool.map(
            lambda job: check(job[0], job[1], job[2], options.root, out_dir), jobs))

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
