#!/usr/bin/env python3
"""Line and branch coverage of the RTL, per unit and per build, and the cover points."""

import argparse
import fnmatch
import os
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import run_tests  # noqa: E402

TARGET = 90.0

# Units are groups of RTL files; every measured file must fall in exactly one
UNITS = [
    ("acq", ["cpg_acq*"]),
    ("bus", ["cpg_bus*"]),
    ("chan", ["cpg_chan*"]),
    ("corr", ["cpg_corr*"]),
    ("fe", ["cpg_fe*"]),
    ("gen", ["cpg_gen*"]),
    ("loop", ["cpg_loop*"]),
    ("meas", ["cpg_meas*"]),
    ("pred", ["cpg_pred*"]),
    ("time", ["cpg_time*"]),
    ("lib", ["cpg_fifo_*", "cpg_ram_*", "cpg_sync.v", "cpg_reset_sync.v", "cpg_clock_gate.v"]),
    ("top", ["cpg_core.v", "cpg_top_*"]),
]

# Top-level file lists name the build
BUILD_LISTS = {"dv/tb/files_l1.f": "l1", "dv/tb/files_l1l5.f": "l1l5"}
BUILDS = ["l1", "l1l5"]

# Compile jobs of a top-level build. Its C++ is grouped into about as many files
# as it has jobs, and with two the largest group took longer than the testbench
# file that cannot be split.
TOP_BUILD_JOBS = 4


class Problem(Exception):
    pass


def read_rows(path, fields):
    """Rows of a listing: at least `fields` words, comments after #."""
    rows = []
    with open(path) as listing:
        for number, line in enumerate(listing, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            words = line.split(None, fields - 1)
            if len(words) < fields:
                raise Problem("%s:%d: cannot parse '%s'" % (path, number, line))
            rows.append((number, words))
    return rows


def unit_of(name):
    units = [unit for unit, patterns in UNITS if any(fnmatch.fnmatchcase(name, p) for p in patterns)]
    if len(units) != 1:
        raise Problem("rtl/%s belongs to %s units" % (name, len(units) or "no"))
    return units[0]


# Coverage data: one point a line, C '<key>' <count>, with the key's fields
# separated by \001 and each name from its value by \002
POINT = re.compile(r"^C '(.*)' (\d+)$")


def read_points(path, root):
    """Points of a coverage file as {key: count}, key (type, file, line, column, comment)."""
    points = {}
    with open(path, errors="replace") as data:
        for number, line in enumerate(data, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            match = POINT.match(line)
            if not match:
                raise Problem("%s:%d: unparsed line" % (path, number))
            fields = {}
            for field in match.group(1).split("\001"):
                if field:
                    name, _, value = field.partition("\002")
                    fields[name] = value
            try:
                name = os.path.relpath(os.path.realpath(fields["f"]), root)
                key = (fields["t"], name, int(fields["l"]), int(fields.get("n", 0)),
                       fields.get("o", ""), fields.get("S", fields["l"]))
            except (KeyError, ValueError):
                raise Problem("%s:%d: point without type, file or line" % (path, number))
            points[key] = points.get(key, 0) + int(match.group(2))
    return points


def span_lines(span):
    """Source lines of a point's span, such as 6-7,10."""
    lines = set()
    for piece in span.split(","):
        first, _, last = piece.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


class Exclusions:
    def __init__(self, path):
        self.rows = []
        for number, (name, where, reason) in [(n, self._split(w)) for n, w in read_rows(path, 2)]:
            self.rows.append([number, name, where, reason, 0])
        self.path = path

    @staticmethod
    def _split(words):
        place, reason = words[0], words[1].strip()
        name, _, lines = place.partition(":")
        where = None
        if lines:
            first, _, last = lines.partition("-")
            if not first.isdigit() or (last and not last.isdigit()):
                raise Problem("bad line range in %s" % place)
            where = (int(first), int(last or first))
        return name, where, reason

    def match(self, name, lines):
        """Row that excludes a point of file `name` on `lines`, or None."""
        for row in self.rows:
            if row[1] != name:
                continue
            if row[2] is None or any(row[2][0] <= line <= row[2][1] for line in lines):
                row[4] += 1
                return row
        return None


def figures(points, exclusions, build_keys):
    """Per unit and in total: [lines hit, lines, branches hit, branches]."""
    lines = {}
    branches = {}
    for key in build_keys:
        kind, name, _, _, _, span = key
        if kind not in ("line", "branch") or not name.startswith("rtl/"):
            continue
        hit = points.get(key, 0) > 0
        covered = span_lines(span)
        if exclusions.match(name, covered):
            continue
        unit = unit_of(os.path.basename(name))
        for line in covered:
            lines[(unit, name, line)] = lines.get((unit, name, line), False) or hit
        if kind == "branch":
            branches[key] = (unit, hit)
    table = {}
    for (unit, _, _), hit in lines.items():
        row = table.setdefault(unit, [0, 0, 0, 0])
        row[0] += hit
        row[1] += 1
    for unit, hit in branches.values():
        row = table.setdefault(unit, [0, 0, 0, 0])
        row[2] += hit
        row[3] += 1
    table["total"] = [sum(row[i] for row in table.values()) for i in range(4)]
    return table, lines


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def run_all(tests, root, out_dir, jobs, unit_nice):
    """Run the tests and their builds, the longest path first. The top-level builds
    and their longest runs make that path, so the unit tests are niced."""
    for test in tests:
        if test.files in BUILD_LISTS:
            test.build_jobs = TOP_BUILD_JOBS
        else:
            test.nice = unit_nice
    return run_tests.run_all(tests, root, out_dir, jobs, "coverage")


def fill(template, values):
    for key, value in values.items():
        template = template.replace("{%s}" % key, value)
    return template


def tool(name, values, log):
    template = os.environ.get(name, "")
    if not template:
        raise Problem("%s is not set (tools/tools.mk)" % name)
    command = fill(template, values)
    log.write("$ %s\n" % command)
    result = subprocess.run(command, shell=True, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                            universal_newlines=True)
    log.write(result.stdout)
    if result.returncode != 0:
        raise Problem("%s failed (exit %d), see the log" % (name, result.returncode))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--manifest", required=True)
    parser.add_argument("--tests", required=True, help="tests run under coverage")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--misses", required=True)
    parser.add_argument("--points", required=True, help="cover points of the test plan")
    parser.add_argument("--out", default="build/coverage")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    parser.add_argument("--unit-nice", type=int, default=0,
                        help="niceness of the unit tests beside the top-level builds and runs")
    parser.add_argument("--report-only", action="store_true",
                        help="read the data of an earlier run instead of running the tests")
    options = parser.parse_args()
    root = os.path.abspath(".")
    started = time.time()
    failures = []

    try:
        exclusions = Exclusions(options.exclude)
        for row in exclusions.rows:
            if not row[3]:
                raise Problem("%s:%d: exclusion without a reason" % (options.exclude, row[0]))
        misses = {}
        for number, words in read_rows(options.misses, 5):
            build, unit, kind, figure, reason = words
            if build not in BUILDS or kind not in ("lines", "branches"):
                raise Problem("%s:%d: cannot parse" % (options.misses, number))
            misses[(build, unit, kind)] = (float(figure.rstrip("%")), reason)
        points_wanted = [words[0] for _, words in read_rows(options.points, 2)]

        tests_by_name = {t.name: t for t in run_tests.read_manifest(options.manifest)}
        chosen = []
        for number, words in read_rows(options.tests, 1):
            name = words[0]
            if name not in tests_by_name:
                raise Problem("%s:%d: no test %s" % (options.tests, number, name))
            test = tests_by_name[name]
            # Only plusargs reach the Verilator binary; the rest are team-simulator options
            args = " ".join(a for a in shlex.split(test.args) if a.startswith("+"))
            # The coverage build and counters make a run slower, so each test gets three
            # times its time, and the build the shortest of those of its tests
            chosen.append(run_tests.Test(name, test.files, test.top, args, test.seed,
                                         str(3 * test.timeout), "vcov"))
    except (Problem, OSError, ValueError) as error:
        print("FAIL   %s" % error)
        return 1

    test_out = os.path.join(options.out, "tests")
    os.makedirs(test_out, exist_ok=True)
    if not options.report_only:
        results = run_all(chosen, root, test_out, options.jobs, options.unit_nice)
        for result in results:
            word = "PASS" if result.passed else "FAIL"
            print("%-6s %-36s %7.1f s  %s" % (word, result.test.name, result.seconds, result.reason))
            if not result.passed:
                failures.append("test %s failed: %s" % (result.test.name, result.reason))
    else:
        for test in chosen:
            path = os.path.join(test_out, test.name, "result.txt")
            outcome = open(path).read().strip() if os.path.exists(path) else "not run"
            if outcome != "PASS":
                failures.append("test %s: %s" % (test.name, outcome))

    # Data of every test
    data = {}
    for test in chosen:
        path = os.path.join(test_out, test.name, "coverage.dat")
        if not os.path.exists(path):
            failures.append("no coverage data from %s" % test.name)
            continue
        try:
            data[test.name] = read_points(path, root)
        except Problem as error:
            failures.append(str(error))

    report = ["make coverage: line and branch coverage of rtl/ from %d tests of %s, target %.0f %%" % (
        len(chosen), options.tests, TARGET)]
    log = open(os.path.join(options.out, "tools.log"), "w")
    for build in BUILDS:
        tops = [t for t in chosen if BUILD_LISTS.get(t.files) == build]
        units = [t for t in chosen if t.files not in BUILD_LISTS]
        if not tops:
            failures.append("no top-level test of the %s build under coverage" % build)
            continue
        if any(t.name not in data for t in tops + units):
            continue
        # The build's points are those its top-level runs carry; unit runs add hits
        build_keys = set()
        for test in tops:
            build_keys.update(data[test.name])
        merged = {}
        for test in tops + units:
            for key, count in data[test.name].items():
                merged[key] = merged.get(key, 0) + count
        try:
            table, lines = figures(merged, exclusions, build_keys)
        except Problem as error:
            failures.append(str(error))
            continue

        folder = os.path.join(options.out, build)
        os.makedirs(folder, exist_ok=True)
        merged_path = os.path.join(folder, "coverage.dat")
        try:
            tool("COV_MERGE_CMD", {"out": merged_path, "inputs": " ".join(
                os.path.join(test_out, t.name, "coverage.dat") for t in tops + units)}, log)
            tool("COV_INFO_CMD", {"out": os.path.join(folder, "coverage.info"),
                                  "input": merged_path}, log)
            tool("COV_ANNOTATE_CMD", {"dir": os.path.join(folder, "annotated"),
                                      "input": merged_path}, log)
        except Problem as error:
            failures.append(str(error))

        with open(os.path.join(folder, "uncovered.txt"), "w") as uncovered:
            for (unit, name, line), hit in sorted(lines.items()):
                if not hit:
                    uncovered.write("%s:%d\n" % (name, line))

        report.append("")
        report.append("Build %s: %s" % (build, ", ".join(t.name for t in tops)))
        report.append("%-6s %9s %15s %9s %15s  %s" % ("unit", "lines", "", "branches", "", "status"))
        for unit in [u for u, _ in UNITS if u in table] + ["total"]:
            row = table[unit]
            status = []
            for kind, hit, total in (("lines", row[0], row[1]), ("branches", row[2], row[3])):
                figure = percent(hit, total)
                listed = misses.pop((build, unit, kind), None)
                if figure >= TARGET:
                    if listed:
                        status.append("%s met, listed as a miss" % kind)
                elif listed and abs(listed[0] - figure) < 0.05:
                    status.append("%s known miss (%s)" % (kind, listed[1]))
                elif listed:
                    status.append("%s %.1f%%, listed as %.1f%%" % (kind, figure, listed[0]))
                    failures.append("%s %s %s at %.1f%%, listed as %.1f%%" % (
                        build, unit, kind, figure, listed[0]))
                else:
                    status.append("%s below %.0f%%" % (kind, TARGET))
                    failures.append("%s %s %s at %.1f%%" % (build, unit, kind, figure))
            report.append("%-6s %8.1f%% %7d of %-6d %8.1f%% %7d of %-6d  %s" % (
                unit, percent(row[0], row[1]), row[0], row[1], percent(row[2], row[3]), row[2],
                row[3], "; ".join(status) or "ok"))
    log.close()

    for (build, unit, kind), (figure, _) in sorted(misses.items()):
        failures.append("miss listed for %s %s %s, which was not measured" % (build, unit, kind))
    for row in exclusions.rows:
        if row[4] == 0:
            failures.append("%s:%d: exclusion matches no point" % (options.exclude, row[0]))

    # Cover points: counts of the cover properties in dv/coverage
    report.append("")
    report.append("Cover points")
    counts = {}
    hitters = {}
    for name, points in data.items():
        for key, count in points.items():
            if key[0] != "user" or not key[1].startswith("dv/coverage/"):
                continue
            counts[key[4]] = counts.get(key[4], 0) + count
            if count:
                hitters.setdefault(key[4], []).append(name)
    for label in points_wanted:
        if label not in counts:
            failures.append("cover point %s is not compiled in any run" % label)
            report.append("%-28s %8s  %s" % (label, "missing", ""))
        else:
            report.append("%-28s %8d  %s" % (label, counts[label], " ".join(sorted(
                hitters.get(label, [])))))
            if counts[label] == 0:
                failures.append("cover point %s never hit" % label)
    for label in sorted(set(counts) - set(points_wanted)):
        failures.append("cover point %s is not listed in %s" % (label, options.points))

    report.append("")
    for failure in failures:
        report.append("FAIL   %s" % failure)
    report.append("coverage %s in %.0f s" % ("FAIL" if failures else "PASS", time.time() - started))
    text = "\n".join(report)
    print(text)
    with open(os.path.join(options.out, "report.txt"), "w") as summary:
        summary.write(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
