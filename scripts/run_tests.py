#!/usr/bin/env python3
"""Run the simulation tests declared in the tests.mk files."""

import argparse
import fnmatch
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

import job_pool

DEFAULT_TIMEOUT = 600

# Tests of one testbench share its build: key -> (lock, exit code or None)
BUILDS = {}
BUILDS_LOCK = threading.Lock()

# Processor time of the commands each thread ran
CPU = threading.local()


class Test:
    def __init__(self, name, files, top, args, seed, timeout, sim):
        self.name = name
        self.files = files
        self.top = top
        self.args = args
        self.seed = seed or "1"
        self.timeout = int(timeout or DEFAULT_TIMEOUT)
        self.sim = sim or "team"
        # niceness of the test's commands, and the compile jobs of its build
        self.nice = 0
        self.build_jobs = 2


class Result:
    def __init__(self, test, passed, reason="", kind="", seconds=0.0, log="", cpu=0.0,
                 started=0.0, name=""):
        self.test = test
        self.name = name or test.name
        self.passed = passed
        self.reason = reason
        # kind: pass, fail, build, timeout or missing
        self.kind = kind or ("pass" if passed else "fail")
        self.seconds = seconds
        # processor seconds, including the shared build if this test ran it
        self.cpu = cpu
        self.log = log
        self.started = started


def read_manifest(path):
    tests = []
    with open(path) as manifest:
        for line in manifest:
            line = line.rstrip("\n")
            if not line.strip():
                continue
            fields = (line.split("\t") + [""] * 7)[:7]
            tests.append(Test(*[field.strip() for field in fields]))
    return tests


def read_xfail(path):
    xfail = {}
    if path and os.path.exists(path):
        with open(path) as listing:
            for line in listing:
                line = line.split("#", 1)[0].strip()
                if line:
                    name, _, reason = line.partition(" ")
                    xfail[name] = reason.strip()
    return xfail


def select(tests, patterns):
    """Return the tests matching any pattern, and the patterns matching none."""
    if not patterns:
        return tests, []
    chosen = [t for t in tests if any(fnmatch.fnmatchcase(t.name, p) for p in patterns)]
    unmatched = [p for p in patterns if not any(fnmatch.fnmatchcase(t.name, p) for t in tests)]
    return chosen, unmatched


def tool_setting(kind, item):
    return os.environ.get("SIM_%s_%s" % (kind.upper(), item), "")


def fill(template, values):
    for key, value in values.items():
        template = template.replace("{%s}" % key, value)
    return template


def run_shell(command, cwd, log, timeout, nice=0):
    """Run one command into an open log. Returns the exit code, or None on time-out."""
    log.write("$ %s\n" % command)
    log.flush()
    words = ["/bin/bash", "-c", command]
    if nice:
        words = ["nice", "-n", str(nice)] + words
    process = subprocess.Popen(words, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                               stdin=subprocess.DEVNULL, start_new_session=True)
    code = wait(process, timeout)
    if code is None:
        os.killpg(process.pid, signal.SIGKILL)
        wait(process, None)
    return code


def wait(process, timeout):
    """Wait for a command and charge its processor time, with that of its children, to the
    calling thread's test. Returns the exit code, or None on time-out."""
    deadline = None if timeout is None else time.time() + max(timeout, 1)
    delay = 0.01
    while True:
        pid, status, usage = os.wait4(process.pid, 0 if deadline is None else os.WNOHANG)
        if pid:
            break
        if time.time() > deadline:
            return None
        time.sleep(delay)
        delay = min(2 * delay, 0.05)
    process.returncode = os.waitstatus_to_exitcode(status)
    CPU.seconds = getattr(CPU, "seconds", 0.0) + usage.ru_utime + usage.ru_stime
    return process.returncode


def judge(log_text, errors_regex):
    """Apply the pass rule to a finished run's log."""
    lines = log_text.splitlines()
    passes = sum(1 for line in lines if line.strip() == "RESULT: PASS")
    if any("RESULT: FAIL" in line for line in lines):
        return "RESULT: FAIL in the log"
    if errors_regex:
        pattern = re.compile(errors_regex)
        hits = [line for line in lines if pattern.search(line)]
        if hits:
            return "error reported: %s" % hits[0].strip()[:100]
    if passes == 0:
        return "no RESULT line"
    if passes > 1:
        return "%d RESULT: PASS lines" % passes
    return ""


def build_folder(test, values, out_dir):
    digest = hashlib.sha1(values["files"].encode()).hexdigest()[:8]
    return os.path.abspath(os.path.join(out_dir, "_build", "%s-%s-%s" % (
        test.sim, test.top, digest)))


def ensure_build(test, values, out_dir, deadline):
    """Build a testbench once for all its tests. Returns the exit code, or None on time-out."""
    key = (test.sim, values["files"], test.top)
    folder = values["build"] = build_folder(test, values, out_dir)
    with BUILDS_LOCK:
        entry = BUILDS.setdefault(key, [threading.Lock(), "not built"])
    with entry[0]:
        if entry[1] == "not built":
            shutil.rmtree(folder, ignore_errors=True)
            os.makedirs(folder)
            began = time.time()
            cpu_began = getattr(CPU, "seconds", 0.0)
            with open(os.path.join(folder, "log.txt"), "w") as build_log:
                entry[1] = run_shell(fill(tool_setting(test.sim, "BUILD"), values), folder,
                                     build_log, deadline - time.time(), test.nice)
            with open(os.path.join(folder, "times.txt"), "w") as times:
                times.write("wall %.1f cpu %.1f\n" % (time.time() - began,
                                                     getattr(CPU, "seconds", 0.0) - cpu_began))
        return entry[1]


def shared_build(test, values, out_dir, log, deadline):
    """Build a testbench unless a test before it did, and copy the build's log."""
    code = ensure_build(test, values, out_dir, deadline)
    log.write("build in %s, exit %s\n" % (values["build"], code))
    with open(os.path.join(values["build"], "log.txt"), errors="replace") as build_log:
        log.write(build_log.read())
    return code


def tool_values(test, root, run_dir):
    return {
        "build": "",
        "root": os.path.abspath(root),
        "files": os.path.abspath(os.path.join(root, test.files)),
        "top": test.top,
        "seed": test.seed,
        "args": test.args,
        "dir": run_dir,
        "status": os.path.join(run_dir, "status.txt"),
        "build_jobs": str(test.build_jobs),
    }


def build_name(test):
    return "build:%s:%s" % (test.files, test.top)


def run_build(test, root, out_dir, timeout):
    """Build a testbench as a job of its own, ahead of its tests. The build has the shortest
    time-out of its tests, which it used to share with its first test's run, and each test's
    own time-out then covers its run alone."""
    start = time.time()
    cpu_start = getattr(CPU, "seconds", 0.0)
    values = tool_values(test, root, "")
    if not os.path.isfile(values["files"]):
        return Result(test, False, "missing file list %s" % test.files, "missing",
                      name=build_name(test), started=start)
    code = ensure_build(test, values, out_dir, start + timeout)
    reason = "" if code == 0 else "timed out" if code is None else "exit %s" % code
    return Result(test, code == 0, reason, "" if code is not None else "timeout",
                  time.time() - start, os.path.join(values["build"], "log.txt"),
                  getattr(CPU, "seconds", 0.0) - cpu_start, start, build_name(test))


def run_test(test, root, out_dir):
    start = time.time()
    cpu_start = getattr(CPU, "seconds", 0.0)
    run_dir = os.path.abspath(os.path.join(out_dir, test.name))
    shutil.rmtree(run_dir, ignore_errors=True)
    os.makedirs(run_dir)
    log_path = os.path.join(run_dir, "log.txt")
    status_path = os.path.join(run_dir, "status.txt")

    def finish(passed, reason="", kind=""):
        result = Result(test, passed, reason, kind, time.time() - start, log_path,
                        getattr(CPU, "seconds", 0.0) - cpu_start, start)
        if not os.path.exists(log_path):
            with open(log_path, "w") as log:
                log.write("%s\n" % reason)
        with open(os.path.join(run_dir, "result.txt"), "w") as summary:
            summary.write("PASS\n" if passed else "FAIL %s\n" % reason)
        return result

    files = os.path.join(root, test.files) if test.files else ""
    if not test.files or not test.top:
        return finish(False, "FILES or TOP not set", "missing")
    if not os.path.isfile(files):
        return finish(False, "missing file list %s" % test.files, "missing")
    run_template = tool_setting(test.sim, "RUN")
    if not run_template:
        return finish(False, "unknown simulator %s" % test.sim, "missing")

    values = tool_values(test, root, run_dir)
    deadline = start + test.timeout
    with open(log_path, "w") as log:
        build_template = tool_setting(test.sim, "BUILD")
        if build_template:
            code = shared_build(test, values, out_dir, log, deadline)
            if code is None:
                return finish(False, "build timed out", "timeout")
            if code != 0:
                return finish(False, "build failed (exit %d)" % code, "build")
        code = run_shell(fill(run_template, values), run_dir, log, deadline - time.time(),
                         test.nice)

    if code is None:
        return finish(False, "timed out after %d s" % test.timeout, "timeout")
    refused = tool_setting(test.sim, "REFUSED")
    if refused and os.path.exists(status_path):
        with open(status_path) as status:
            if re.search(refused, status.read(), re.MULTILINE):
                return finish(False, "build failed", "build")
    with open(log_path, errors="replace") as log:
        reason = judge(log.read(), tool_setting(test.sim, "ERRORS"))
    if code != 0:
        return finish(False, "exit %d%s" % (code, ", " + reason if reason else ""))
    if reason:
        return finish(False, reason)
    return finish(True)


def plan(tests, root, out_dir, step, times=None):
    """Jobs of a step: a build for each testbench that has a build step, and the tests,
    each after its build. Their lengths come from the measured table."""
    times = job_pool.read_table() if times is None else times
    builds = {}
    jobs = []
    for test in tests:
        after = None
        if tool_setting(test.sim, "BUILD") and test.files and test.top:
            key = (test.sim, test.files, test.top)
            if key not in builds:
                timeout = min(other.timeout for other in tests if (
                    other.sim, other.files, other.top) == key)
                builds[key] = job_pool.Job(
                    build_name(test),
                    lambda test=test, timeout=timeout: run_build(test, root, out_dir, timeout),
                    job_pool.estimate(times, step, build_name(test), timeout))
            after = builds[key]
        jobs.append(job_pool.Job(test.name, lambda test=test: run_test(test, root, out_dir),
                                 job_pool.estimate(times, step, test.name, test.timeout), after))
    return list(builds.values()) + jobs


def run_all(tests, root, out_dir, jobs, step="test"):
    """Run a step's tests and their builds, and write the times of every job."""
    began = time.time()
    planned = plan(tests, root, out_dir, step)
    results = job_pool.run_jobs(planned, jobs)
    after = {job.name: job.after.name for job in planned if job.after is not None}
    write_times(os.path.join(out_dir, "times.tsv"), results, began, after)
    done = {result.name: result for result in results}
    return [done[test.name] for test in tests]


write_times = job_pool.write_times


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--root", default=".")
    parser.add_argument("--out", default="build/test")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--xfail", default="dv/xfail.list")
    parser.add_argument("--only", default="", help="test names or glob patterns")
    options = parser.parse_args()

    tests = read_manifest(options.manifest)
    names = [t.name for t in tests]
    duplicates = sorted({n for n in names if names.count(n) > 1})
    tests, unmatched = select(tests, options.only.split())
    xfail = read_xfail(options.xfail)

    results = run_all(tests, options.root, options.out, options.jobs) if tests else []
    passed = failed = expected = 0
    width = max([len(t.name) for t in tests] + [8])
    for result in results:
        name = result.test.name
        if result.passed:
            word = "XPASS" if name in xfail else "PASS"
            passed += 1
            note = "listed as failing: %s" % xfail[name] if name in xfail else ""
        elif name in xfail:
            word = "XFAIL"
            expected += 1
            note = "%s (%s)" % (result.reason, xfail[name])
        else:
            word = "FAIL"
            failed += 1
            note = "%s, see %s" % (result.reason, os.path.relpath(result.log))
        print("%-6s %-*s %6.1f s  %s" % (word, width, name, result.seconds, note))

    for name in duplicates:
        print("FAIL   test %s is declared more than once" % name)
        failed += 1
    for pattern in unmatched:
        print("FAIL   no test matches %s" % pattern)
        failed += 1
    if not tests and not unmatched:
        print("FAIL   no tests declared")
        failed += 1

    closing = "%d passed, %d failed" % (passed, failed)
    if expected:
        closing += ", %d xfail" % expected
    print(closing)
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
