#!/usr/bin/env python3
"""Write a copy of one RTL file with a row of the mutant table applied."""
import argparse
import os
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "scripts"))

import mutants  # noqa: E402


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("row", help="row id, such as M013")
    parser.add_argument("out", help="file to write, relative to the repository")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "mutants.tsv"))
    options = parser.parse_args()

    rows = [row for row in mutants.read_table(options.table) if row["id"] == options.row]
    if len(rows) != 1:
        sys.exit("row %s not found once in %s" % (options.row, options.table))
    row = rows[0]

    with open(os.path.join(ROOT, row["file"])) as source:
        lines = source.read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index] != row["old"]:
        sys.exit("%s:%s no longer reads as the row's old text" % (row["file"], row["line"]))
    lines[index] = row["new"]

    out = os.path.join(ROOT, options.out)
    os.makedirs(os.path.dirname(out), exist_ok=True)
    with open(out, "w") as target:
        target.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
