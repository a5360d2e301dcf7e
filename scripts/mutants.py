#!/usr/bin/env python3
"""Draw one-line RTL faults into the mutant table and run them against their tests.

A drawn line is classed as control when it holds a condition (if, case, ?:) or
assigns a signal whose name marks it as control (valid, ready, enable, state,
count, pointer, request, acknowledge, full, empty, hold, clear, reset and the
like). Every other line is data.
"""

import argparse
import glob
import hashlib
import os
import re
import shlex
import shutil
import subprocess
import sys
import tempfile
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import job_pool  # noqa: E402
import run_tests  # noqa: E402

COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "status"]
MAX_WAIVED = 2

UNIT_FILES = {
    "lib": ["rtl/cpg_ram_sp.v", "rtl/cpg_ram_1r1w.v", "rtl/cpg_sync.v", "rtl/cpg_reset_sync.v",
            "rtl/cpg_clock_gate.v", "rtl/cpg_fifo_async.v", "rtl/cpg_fifo_sync.v"],
}

# Test that a drawn line of the file is run against, where the test names alone don't tell
FILE_TESTS = {
    "rtl/cpg_ram_sp.v": "lib_ram",
    "rtl/cpg_ram_1r1w.v": "lib_ram",
    "rtl/cpg_sync.v": "lib_sync",
    "rtl/cpg_reset_sync.v": "lib_sync",
    "rtl/cpg_clock_gate.v": "lib_sync",
    "rtl/cpg_fifo_async.v": "lib_fifo_async_reset",
    "rtl/cpg_fifo_sync.v": "lib_fifo_sync_reset",
}

CONTROL_NAME = re.compile(
    r"(valid|ready|_en\b|\ben_|enable|\bwe\b|state|count|ptr|pointer|req|ack|hold|clear|full|"
    r"empty|push|pop|rst|reset|busy|done|start|stop|last|first|sel|grant|flag|armed|lock)",
    re.IGNORECASE)
DECLARATION = re.compile(
    r"^\s*(reg|wire|logic|integer|genvar|localparam|parameter|input|output|inout)\b")
SKIPPED_TEXT = re.compile(r"^\s*(`|module\b|endmodule\b|function\b|endfunction\b)")


# Lines and the parts of them a fault may touch

def unit_files(unit):
    if unit in UNIT_FILES:
        return UNIT_FILES[unit]
    names = glob.glob("rtl/cpg_%s.v" % unit) + glob.glob("rtl/cpg_%s_*.v" % unit)
    return sorted(names)


def code_lines(path):
    """Yield (number, text) for lines that are not blank, comment, declaration or port lines."""
    in_comment = False
    in_header = False
    with open(path) as source:
        for number, text in enumerate(source, 1):
            text = text.rstrip("\n")
            code = text
            if in_comment:
                if "*/" not in code:
                    continue
                code = code.split("*/", 1)[1]
                in_comment = False
            if "/*" in code and "*/" not in code.split("/*", 1)[1]:
                in_comment = True
                code = code.split("/*", 1)[0]
            code = re.sub(r"/\*.*?\*/", "", code).split("//", 1)[0]
            if re.match(r"^\s*module\b", code):
                in_header = True
            if in_header:
                if re.search(r"\)\s*;", code):
                    in_header = False
                continue
            if not code.strip() or "\t" in text:
                continue
            if DECLARATION.match(code) and "=" not in code:
                continue
            if re.match(r"^\s*(localparam|parameter)\b", code) or SKIPPED_TEXT.match(code):
                continue
            yield number, text, code


def balanced_end(text, start):
    """Index just past the parenthesis group that opens at text[start]."""
    depth = 0
    for index in range(start, len(text)):
        if text[index] == "(":
            depth += 1
        elif text[index] == ")":
            depth -= 1
            if depth == 0:
                return index + 1
    return -1


def split_assignment(statement):
    """Return (target, target_end, rhs_start) for an assignment statement, or None."""
    match = re.match(r"^\s*(assign\s+)?", statement)
    index = match.end()
    if statement[index:index + 1] == "{":
        depth = 0
        for position in range(index, len(statement)):
            depth += {"{": 1, "}": -1}.get(statement[position], 0)
            if depth == 0:
                index = position + 1
                break
    else:
        name = re.match(r"[A-Za-z_][\w.]*", statement[index:])
        if not name:
            return None
        index += name.end()
        while True:
            space = re.match(r"\s*\[", statement[index:])
            if not space:
                break
            depth = 0
            for position in range(index + space.end() - 1, len(statement)):
                depth += {"[": 1, "]": -1}.get(statement[position], 0)
                if depth == 0:
                    index = position + 1
                    break
            else:
                return None
    target_end = index
    operator = re.match(r"\s*(<=|=)(?!=)", statement[index:])
    if not operator:
        return None
    return statement[match.end():target_end], target_end, index + operator.end()


def regions(code):
    """Spans of the line that hold expressions: a condition, the right-hand side, and last
    the target's indexes."""
    spans = []
    statement_start = 0
    condition = re.match(r"^\s*(end\s+)?(else\s+)?(if|while)\s*\(", code)
    if condition:
        open_index = code.index("(", condition.start(3))
        close_index = balanced_end(code, open_index)
        if close_index < 0:
            return [], None, ""
        spans.append((open_index + 1, close_index - 1))
        statement_start = close_index
    else:
        label = re.match(r"^\s*([\w']+|default)\s*:(?!:)", code)
        if label and not re.match(r"^\s*\w+\s*:\s*(assert|assume|cover)\b", code):
            statement_start = label.end()
    statement = code[statement_start:]
    assignment = split_assignment(statement)
    target = ""
    if assignment:
        target, target_end, rhs_start = assignment
        spans.append((statement_start + rhs_start, len(code)))
        bracket = statement.find("[", 0, target_end)
        if bracket >= 0:
            spans.append((statement_start + bracket, statement_start + target_end))
    elif re.match(r"^\s*(case|casez)\s*\(", statement):
        spans.append((statement_start, len(code)))
    elif not condition and not re.match(r"^\s*(always|initial|for|begin|end)\b", statement):
        spans.append((statement_start, len(code)))
    return spans, condition, target


def classify(code, condition, target):
    if condition or re.search(r"\bcase[z]?\b|\?", code):
        return "control"
    if target and CONTROL_NAME.search(target.split("[", 1)[0]):
        return "control"
    return "data"


# Fault operators, tried in order; the first that applies is used

def find_token(code, spans, pattern):
    for start, end in spans:
        for match in re.finditer(pattern, code[start:end]):
            inside = code[:start + match.start()]
            # skip part-select ranges such as [WIDTH-1:0]
            if inside.count("[") > inside.count("]"):
                rest = code[start + match.end():]
                close = rest.find("]")
                if close >= 0 and ":" in rest[:close]:
                    continue
            return start + match.start(), start + match.end(), match.group(0)
    return None


SWAPS = [
    (r"==|!=", {"==": "!=", "!=": "=="}),
    (r"(?<![<>=!])<=|(?<![<])<(?![<=])", {"<=": "<", "<": "<="}),
    (r"(?<![>=\-|])>=|(?<![>=\-|])>(?![>=])", {">=": ">", ">": ">="}),
    (r"(?<![&~])&(?![&])|(?<![|~])\|(?![|\-=])", {"&": "|", "|": "&"}),
    (r"&&|\|\|", {"&&": "||", "||": "&&"}),
    (r"(?<![+\d'])\+(?![+:])|(?<![\-\d'])-(?![\-:>])", {"+": "-", "-": "+"}),
]


def mutate(code, text):
    """Return (new_text, operator) for the first operator that applies, or None."""
    spans, condition, _ = regions(code)
    if not spans:
        return None
    for pattern, table in SWAPS:
        found = find_token(code, spans, pattern)
        if found:
            start, end, token = found
            return text[:start] + table[token] + text[end:], "%s to %s" % (token, table[token])
    if condition:
        start, end = spans[0]
        return text[:start] + "!(" + text[start:end] + ")" + text[end:], "invert condition"
    for old, new in (("1'b1", "1'b0"), ("1'b0", "1'b1")):
        found = find_token(code, spans, re.escape(old))
        if found:
            start, end, _ = found
            return text[:start] + new + text[end:], "constant %s to %s" % (old, new)
    found = find_token(code, spans, r"~")
    if found:
        start, end, _ = found
        return text[:start] + text[end:], "remove ~"
    found = find_token(code, spans, r"\[(\d+|[A-Za-z_]\w*)\]")
    if found:
        start, end, token = found
        index = token[1:-1]
        if index.isdigit():
            changed = str(int(index) - 1) if int(index) > 0 else str(int(index) + 1)
        else:
            changed = index + " + 1'b1"
        return text[:start] + "[" + changed + "]" + text[end:], "index by one"
    return None


# The table

def read_table(path):
    rows = []
    if os.path.exists(path):
        with open(path) as table:
            for line in table:
                line = line.rstrip("\n")
                if not line or line.startswith("#") or line.startswith("id\t"):
                    continue
                fields = (line.split("\t") + [""] * len(COLUMNS))[:len(COLUMNS)]
                rows.append(dict(zip(COLUMNS, fields)))
    return rows


def append_rows(path, rows):
    new_file = not os.path.exists(path)
    with open(path, "a") as table:
        if new_file:
            table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")


def random_source(seed):
    """A byte stream for shuf, made from the seed alone."""
    path = os.path.join("build", "mutants", "random-%s.bin" % seed)
    os.makedirs(os.path.dirname(path), exist_ok=True)
    with open(path, "wb") as stream:
        for block in range(4096):
            stream.write(hashlib.sha256(("%s:%d" % (seed, block)).encode()).digest())
    return path


def pick_test(unit, path, tests):
    """The unit's test whose name is closest to the file's module name."""
    if path in FILE_TESTS:
        return FILE_TESTS[path]
    module = os.path.splitext(os.path.basename(path))[0].replace("cpg_", "", 1)
    names = [t.name for t in tests if t.name.startswith(unit + "_") or t.name == unit]
    best = None
    for name in names:
        stem = name[len(unit) + 1:] if name != unit else ""
        key = module[len(unit) + 1:] if module.startswith(unit + "_") else module
        score = os.path.commonprefix([stem, key])
        if best is None or len(score) > len(best[0]):
            best = (score, name)
    return best[1] if best else ""


def changed_lines(revision, path):
    """Line numbers of path added or changed since revision (every line of a new file)."""
    diff = subprocess.check_output(["git", "diff", "-U0", revision, "--", path], text=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", diff, re.M):
        first, length = int(match.group(1)), int(match.group(2) or 1)
        numbers.update(range(first, first + length))
    return numbers


def draw(options):
    if not os.path.exists(options.manifest):
        subprocess.check_call(["make", "-s", "manifest"])
    tests = run_tests.read_manifest(options.manifest)
    rows = read_table(options.table)
    taken = {(row["file"], row["line"]) for row in rows}
    files = options.files.split() if options.files else unit_files(options.unit)
    if not files:
        print("no RTL files for unit %s" % options.unit)
        return 1

    candidates = {}
    for path in files:
        fresh = changed_lines(options.since, path) if options.since else None
        for number, text, code in code_lines(path):
            if (path, str(number)) in taken:
                continue
            if fresh is not None and number not in fresh:
                continue
            change = mutate(code, text)
            if not change or change[0] == text:
                continue
            spans, condition, target = regions(code)
            line_class = classify(code, condition, target)
            if options.line_class in ("any", line_class):
                candidates["%s:%d" % (path, number)] = (path, number, text, change, line_class)

    if len(candidates) < options.count:
        print("only %d lines to draw from" % len(candidates))
        return 1
    with tempfile.NamedTemporaryFile("w", delete=False) as listing:
        listing.write("\n".join(candidates) + "\n")
    order = subprocess.check_output(
        ["shuf", "--random-source=%s" % random_source(options.seed), listing.name], text=True)
    os.unlink(listing.name)

    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] + [0])
    new_rows = []
    for key in order.split()[:options.count]:
        path, number, text, (new_text, operator), line_class = candidates[key]
        test = options.test or pick_test(options.unit, path, tests)
        new_rows.append({
            "id": "M%03d" % next_id, "unit": options.unit, "class": line_class, "file": path,
            "line": number, "old": text, "new": new_text, "test": test,
            "status": "drawn with seed %s (%s)" % (options.seed, operator),
        })
        next_id += 1
    append_rows(options.table, new_rows)
    for row in new_rows:
        print("%s %-7s %s:%s  %s" % (row["id"], row["class"], row["file"], row["line"],
                                     row["new"].strip()))
    return 0


# Running

def equivalence_proof(row):
    """The proof named by a row marked 'equivalent: <config>', or None."""
    status = row["status"].strip()
    if not status.lower().startswith("equivalent:"):
        return None
    return status.split(":", 1)[1].split()[0].strip().rstrip(";,")


def prove_equivalent(proof, work):
    """Run the row's equivalence proof; only a completed proof counts."""
    if not os.path.isfile(proof):
        return "ERROR", "proof %s missing" % proof
    folder = os.path.dirname(os.path.abspath(proof))
    out = os.path.join(os.path.abspath(work), "proof")
    log_path = os.path.join(os.path.abspath(work), "proof.log")
    command = "eqy -f -d %s %s" % (shlex.quote(out), shlex.quote(os.path.basename(proof)))
    try:
        with open(log_path, "w") as log:
            code = run_tests.run_shell(command, folder, log, 1800)
    except OSError as error:
        return "ERROR", "proof did not run: %s" % error
    if code is None:
        return "ERROR", "proof timed out after 1800 s"
    with open(log_path, errors="replace") as log:
        proved = "Successfully proved designs equivalent" in log.read()
    if code == 0 and proved:
        return "EQUIVALENT", "proved by %s" % proof
    return "ERROR", "proof %s did not pass" % proof


def run_row(row, tests, jobs_root):
    """Apply one row to a copy of the tree and run its test."""
    work = os.path.join(jobs_root, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    for folder in ("rtl", "dv", "lint"):
        if os.path.isdir(folder):
            shutil.copytree(folder, os.path.join(work, folder))
    target = os.path.join(work, row["file"])
    if not os.path.isfile(target):
        return "GONE", "file missing"
    with open(target) as source:
        lines = source.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        return "GONE", "line no longer reads as the old text"
    lines[index] = row["new"]
    with open(target, "w") as source:
        source.write("\n".join(lines))

    test = tests.get(row["test"])
    if test is None:
        return "ERROR", "unknown test %s" % row["test"]
    result = run_tests.run_test(test, work, os.path.join(work, "test"))
    if result.passed:
        proof = equivalence_proof(row)
        if proof:
            return prove_equivalent(proof, work)
        return "SURVIVED", ""
    if result.kind == "fail":
        return "KILLED", result.reason
    return "ERROR", result.reason


def run(options):
    rows = read_table(options.table)
    if options.unit:
        units = [options.unit]
    else:
        if not os.path.exists(options.units_file):
            print("FAIL missing %s" % options.units_file)
            print("0 passed, 1 failed")
            return 1
        with open(options.units_file) as listing:
            units = [line.split("#", 1)[0].strip() for line in listing]
        units = [unit for unit in units if unit]
    chosen = [row for row in rows if row["unit"] in units]
    tests = {t.name: t for t in run_tests.read_manifest(options.manifest)}
    waived = [row for row in rows if row["status"].lower().startswith("waived")]

    jobs_root = options.out
    os.makedirs(jobs_root, exist_ok=True)
    times = job_pool.read_table()
    began = time.time()
    records = []

    def timed(row):
        start = time.time()
        run_tests.CPU.seconds = 0.0
        outcome = run_row(row, tests, jobs_root)
        records.append(job_pool.Times(row["id"], start, time.time() - start,
                                      run_tests.CPU.seconds))
        return outcome

    # A row not measured yet counts as long as its test in the test step
    jobs = []
    for row in chosen:
        test = tests.get(row["test"])
        timeout = test.timeout if test else run_tests.DEFAULT_TIMEOUT
        guess = times.get(("test", row["test"]), job_pool.UNKNOWN_SHARE * timeout)
        jobs.append(job_pool.Job(row["id"], lambda row=row: timed(row),
                                 times.get(("mutants", row["id"]), guess)))
    outcomes = job_pool.run_jobs(jobs, options.jobs)
    job_pool.write_times(os.path.join(jobs_root, "times.tsv"), records, began)

    passed = failed = 0
    with open(os.path.join(jobs_root, "results.tsv"), "w") as results:
        for row, (outcome, note) in zip(chosen, outcomes):
            is_waived = row in waived
            if outcome in ("KILLED", "EQUIVALENT") or (outcome == "SURVIVED" and is_waived):
                passed += 1
            else:
                failed += 1
            shown = "WAIVED" if outcome == "SURVIVED" and is_waived else outcome
            place = "%s:%s" % (row["file"], row["line"])
            print("%-8s %-5s %-8s %-7s %-28s %-30s %s" % (
                shown, row["id"], row["unit"], row["class"], place, row["test"], note[:60]))
            results.write("\t".join([row["id"], shown, note]) + "\n")
    for unit in units:
        if not any(row["unit"] == unit for row in rows):
            print("FAIL     unit %s has no rows in %s" % (unit, options.table))
            failed += 1
    if len(waived) > MAX_WAIVED:
        print("FAIL     %d rows waived, at most %d allowed" % (len(waived), MAX_WAIVED))
        failed += 1
    if not units:
        print("FAIL     no units listed in %s" % options.units_file)
        failed += 1
    print("%d passed, %d failed" % (passed, failed))
    return 0 if failed == 0 else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__,
                                     formatter_class=argparse.RawDescriptionHelpFormatter)
    parser.add_argument("--table", default="dv/mutants.tsv")
    parser.add_argument("--manifest", default="build/test/manifest.tsv")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append newly drawn rows to the table")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", required=True)
    draw_parser.add_argument("--class", dest="line_class", default="any",
                             choices=["any", "control", "data"])
    draw_parser.add_argument("--files", default="", help="RTL files, if not the unit's own")
    draw_parser.add_argument("--test", default="", help="test for every drawn row")
    draw_parser.add_argument("--since", default="",
                             help="draw only lines added or changed since this revision")

    run_parser = commands.add_parser("run", help="apply each row to a copy and run its test")
    run_parser.add_argument("--unit", default="")
    run_parser.add_argument("--units-file", default="dv/mutants_units.list")
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--out", default=os.path.join("build", "mutants"))

    # shared options may also follow the sub-command
    for sub in (draw_parser, run_parser):
        sub.add_argument("--table", default=argparse.SUPPRESS)
        sub.add_argument("--manifest", default=argparse.SUPPRESS)

    options = parser.parse_args()
    if options.command == "draw":
        return draw(options)
    return run(options)


if __name__ == "__main__":
    sys.exit(main())
