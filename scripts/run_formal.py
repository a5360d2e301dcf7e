#!/usr/bin/env python3
"""Run every proof listed in the formal proof list and report one line each.

A proof passes only when SymbiYosys finishes it with PASS. A failed, unknown,
timed-out or erroring proof fails, and so does a listed proof whose file or
task is missing, or a task in a proof file that the list leaves out. A proof
listed with 'xfail <reason>' is a known design fault: its counterexample is
reported as XFAIL, and anything but a counterexample still fails.
"""

import argparse
import os
import re
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import job_pool  # noqa: E402


def read_list(path):
    """Rows of (file, task, kind) and the known-fault reasons from the proof list."""
    rows = []
    xfail = {}
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split(None, 4)
            if len(fields) < 3 or fields[2] not in ("prove", "bmc") or (
                    len(fields) > 3 and (fields[3] != "xfail" or len(fields) < 5)):
                raise ValueError("%s:%d: expected '<file>.sby <task> prove|bmc [xfail <reason>]'"
                                 % (path, number))
            rows.append(tuple(fields[:3]))
            if len(fields) == 5:
                xfail[tuple(fields[:2])] = fields[4]
    return rows, xfail


def sby_sections(path):
    """Section name to lines, for the parts of an .sby file we read."""
    sections = {}
    name = None
    with open(path) as source:
        for line in source:
            line = line.rstrip("\n")
            match = re.match(r"^\[(\w+)\]\s*$", line.strip())
            if match:
                name = match.group(1)
                sections.setdefault(name, [])
            elif name and line.strip() and not line.strip().startswith("#"):
                sections[name].append(line.strip())
    return sections


def task_lines(lines, tags):
    """Lines of a section that apply to a task with these names and tags."""
    kept = []
    for line in lines:
        prefix, _, rest = line.partition(":")
        if rest and re.match(r"^[\w ]+$", prefix):
            if not tags.intersection(prefix.split()):
                continue
            line = rest.strip()
        kept.append(line)
    return kept


def option(lines, key):
    for line in lines:
        fields = line.split(None, 1)
        if fields and fields[0] == key:
            return fields[1] if len(fields) > 1 else ""
    return None


def task_names(sections):
    return [line.split()[0] for line in sections.get("tasks", [])]


def task_tags(sections, task):
    for line in sections.get("tasks", []):
        if line.split()[0] == task:
            return set(line.replace(":", " ").split())
    return {task}


# Processor seconds of each proof, with its solvers
PROCESSOR = {}


def wait(process, deadline):
    """Exit code and processor seconds of a proof, or None for the code once the deadline
    has passed. The solvers run in the proof's process group, so a late proof is ended
    with all of them."""
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime
        if time.time() > deadline:
            os.killpg(process.pid, signal.SIGKILL)
            _, status, usage = os.wait4(process.pid, 0)
            return None, usage.ru_utime + usage.ru_stime
        time.sleep(0.2)


def run_proof(row, folder, out_root, timeout):
    """Run one task. Returns (passed, result text, seconds, status)."""
    sby_file, task, kind = row
    path = os.path.join(folder, sby_file)
    if not os.path.isfile(path):
        return False, "missing proof file", 0.0, ""
    sections = sby_sections(path)
    if task not in task_names(sections):
        return False, "missing task %s" % task, 0.0, ""
    tags = task_tags(sections, task)
    options = task_lines(sections.get("options", []), tags)
    engines = task_lines(sections.get("engines", []), tags)
    mode = option(options, "mode")
    if (kind == "prove") != (mode == "prove"):
        return False, "list says %s, file says mode %s" % (kind, mode), 0.0, ""
    engine = engines[0] if engines else "no engine"
    depth = option(options, "depth") or "20"

    work = os.path.abspath(os.path.join(out_root, "%s_%s" % (sby_file[:-4], task)))
    log_path = work + ".log"
    start = time.time()
    try:
        with open(log_path, "w") as log:
            process = subprocess.Popen(["sby", "-f", "-d", work, sby_file, task], cwd=folder,
                                       stdout=log, stderr=subprocess.STDOUT,
                                       stdin=subprocess.DEVNULL, start_new_session=True)
    except OSError as error:
        return False, "did not run: %s" % error, 0.0, ""
    code, cpu = wait(process, start + timeout)
    PROCESSOR[row] = cpu
    if code is None:
        return False, "timeout after %d s (%s)" % (timeout, os.path.relpath(log_path)), timeout, ""
    seconds = time.time() - start

    status = ""
    status_path = os.path.join(work, "status")
    if os.path.isfile(status_path):
        with open(status_path) as handle:
            status = handle.read().split()[0:1]
            status = status[0] if status else ""
    if status != "PASS":
        return False, "%s (%s)" % (status or "no status", os.path.relpath(log_path)), seconds, status
    if kind == "prove":
        return True, "proved (induction, %s)" % engine, seconds, status
    return True, "no failure to depth %s (bounded, %s)" % (depth, engine), seconds, status


def proof_name(row):
    return "%s.%s" % (row[0][:-4], row[1])


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--list", default="dv/formal/proofs.list")
    parser.add_argument("--out", default="build/formal")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--timeout", type=int, default=300, help="seconds for one proof")
    options = parser.parse_args()

    folder = os.path.dirname(os.path.abspath(options.list))
    try:
        rows, xfail = read_list(options.list)
    except (OSError, ValueError) as error:
        print("FAIL     %s" % error)
        print("0 passed, 1 failed")
        return 1
    os.makedirs(options.out, exist_ok=True)

    # every task of every proof file must be listed
    extra = []
    for name in sorted(os.listdir(folder)):
        if name.endswith(".sby"):
            for task in task_names(sby_sections(os.path.join(folder, name))):
                if not any(row[0] == name and row[1] == task for row in rows):
                    extra.append("%s %s" % (name, task))

    start = time.time()
    times = job_pool.read_table()
    records = []

    def timed(row):
        began = time.time()
        result = run_proof(row, folder, options.out, options.timeout)
        records.append(job_pool.Times(proof_name(row), began, time.time() - began,
                                      PROCESSOR.get(row, 0.0)))
        return result

    jobs = [job_pool.Job(proof_name(row), lambda row=row: timed(row), job_pool.estimate(
        times, "formal", proof_name(row), options.timeout)) for row in rows]
    results = job_pool.run_jobs(jobs, options.jobs)
    job_pool.write_times(os.path.join(options.out, "times.tsv"), records, start)

    passed = failed = expected = 0
    for row, (ok, text, seconds, status) in zip(rows, results):
        name = proof_name(row)
        reason = xfail.get(row[:2])
        if ok:
            word = "XPASS" if reason else "PASS"
            passed += 1
            if reason:
                text += ", listed as failing: %s" % reason
        elif reason and status == "FAIL":
            word = "XFAIL"
            expected += 1
            text = "counterexample (%s)" % reason
        else:
            word = "FAIL"
            failed += 1
        print("%-6s %-28s %-48s %5.0f s" % (word, name, text, seconds))
    for item in extra:
        print("FAIL   %-28s not in %s" % (item, options.list))
        failed += 1
    if not rows:
        print("FAIL   no proofs listed")
        failed += 1
    print("formal wall time %.0f s" % (time.time() - start))
    closing = "%d passed, %d failed" % (passed, failed)
    if expected:
        closing += ", %d xfail" % expected
    print(closing)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
