#!/usr/bin/env python3
"""Write the bit-exact model's search map of a case, one 128-bit beat a line."""

import argparse

import acq_detector
import acq_fixed
import acq_scenario


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("out")
    options = parser.parse_args()
    case = acq_scenario.read_case(options.case)
    fixed_sums, _ = acq_detector.partial_sums(case)
    fixed = acq_fixed.post(case, fixed_sums)

    # map order: beat (16 r + d) * 128 + h / 4, cell h % 4 in bits 32 (h % 4) up
    cells = [int(value) for value in fixed["noncoh"].reshape(-1)]
    with open(options.out, "w") as handle:
        for first in range(0, len(cells), 4):
            beat = sum(cells[first + i] << (32 * i) for i in range(4))
            handle.write("%032x\n" % beat)


if __name__ == "__main__":
    main()
