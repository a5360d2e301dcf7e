#!/usr/bin/env python3
"""Sweep the residual inside the hypothesis grid and compare the bit-exact
search with the floating-point detector on the same band samples.

Every point is one family (L1 C/A, L1 random BOC(1,1), L5 random code), one
search length (N = 8 with M = 64, or one 128-ms block) and one residual: rate
on a hypothesis or midway, Doppler at a bin centre or midway, delay on a
hypothesis or midway. A point fails when the statistics differ by more than
1.0 dB.
"""

import argparse
import fnmatch
import itertools
import math
import os
import sys
import time
from multiprocessing import Pool

import acq_cases
import acq_detector
import acq_fixed

LIMIT_DB = 1.0


def points(lengths):
    chosen = []
    seed = 100
    for family, length in itertools.product(acq_cases.FAMILIES, lengths):
        for rate_mid, bin_mid, delay_mid in itertools.product((False, True), repeat=3):
            seed += 1
            name = "%s_%s_rate_%s_bin_%s_delay_%s" % (
                family, length, "mid" if rate_mid else "on", "mid" if bin_mid else "on",
                "mid" if delay_mid else "on")
            chosen.append((name, family, length, rate_mid, bin_mid, delay_mid, seed))
    return chosen


def run_point(point):
    name, family, length, rate_mid, bin_mid, delay_mid, seed = point
    start = time.time()
    _, case = acq_cases.sweep_case(name, family, length, rate_mid, bin_mid, delay_mid, seed)
    fixed_sums, float_sums = acq_detector.partial_sums(case)
    det = acq_detector.detect(case, float_sums)
    fixed = acq_fixed.post(case, fixed_sums)
    power, index = fixed["peaks"][0]
    stat_fixed = power / max(1, fixed["floor"])
    return dict(name=name, family="%s_%s" % (family, length),
                det_db=10 * math.log10(det["statistic"]),
                fixed_db=10 * math.log10(max(stat_fixed, 1e-12)),
                det_cell=(det["hyp"], det["bin"], det["rate"]),
                fixed_cell=(index & 511, (index >> 9) & 15, index >> 13),
                saturations=fixed["sat_mf"] + fixed["sat_cell"], seconds=time.time() - start)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--lengths", default="n8m64,n128")
    parser.add_argument("--only", default="*", help="glob on the point names")
    parser.add_argument("--out", default="", help="file for the table")
    options = parser.parse_args()

    chosen = [p for p in points(options.lengths.split(",")) if fnmatch.fnmatch(p[0], options.only)]
    with Pool(max(1, options.jobs)) as pool:
        results = pool.map(run_point, chosen, chunksize=1)

    lines = ["%-44s %9s %9s %7s  %-14s %-14s %s" % (
        "point", "detector", "block", "diff", "detector cell", "block cell", "note")]
    worst = {}
    failures = 0
    for result in results:
        diff = result["fixed_db"] - result["det_db"]
        notes = []
        if abs(diff) > LIMIT_DB:
            notes.append("FAIL")
            failures += 1
        if result["saturations"]:
            notes.append("%d saturations" % result["saturations"])
        lines.append("%-44s %6.2f dB %6.2f dB %+7.3f  %-14s %-14s %s" % (
            result["name"], result["det_db"], result["fixed_db"], diff,
            "%d,%d,%d" % result["det_cell"], "%d,%d,%d" % result["fixed_cell"], " ".join(notes)))
        family = result["family"]
        if family not in worst or abs(diff) > abs(worst[family]):
            worst[family] = diff
    lines.append("")
    lines.append("worst difference per family (block less detector)")
    for family, diff in worst.items():
        lines.append("  %-14s %+7.3f dB" % (family, diff))
    lines.append("%d points, %d more than %.1f dB off" % (len(results), failures, LIMIT_DB))
    text = "\n".join(lines)
    print(text)
    if options.out:
        os.makedirs(os.path.dirname(os.path.abspath(options.out)), exist_ok=True)
        with open(options.out, "w") as handle:
            handle.write(text + "\n")
    if not results:
        print("no sweep point matches %s" % options.only)
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
