#!/usr/bin/env python3
"""Partial sums and expected results of a long search for the cpg_acqpost testbench.

The search runs through the bit-exact front end and matched filter on the
case's band samples. The scaled partial sums go to partial.hex (one line per
hypothesis and millisecond, Q in bits 31:16 and I in bits 15:0), and
drift.expect holds the bit-exact record fields, the floating-point detector's
statistic and peak cell, and the code drift of the peak's bin and rate.
"""

import argparse
import math
import os
import sys
import time

import numpy as np

import acq_detector
import acq_fixed
import acq_scenario


def peak_drift(case, rate, dbin):
    """Largest code drift in hypotheses applied to the cells of one rate and bin."""
    q, _, _, total_ms = acq_scenario.search_constants(case)
    n_coh = 1 << max(3, min(7, case["coh_log2"]))
    u = case["bin"] * q
    rho = (case["rate_step"] * q * q) >> 24
    d_f = acq_fixed.signed32((u * case["kaid"]) >> 53)
    d_r = acq_fixed.signed32((rho * case["kaid"]) >> 53)
    largest = 0
    for block in range(total_ms // n_coh):
        t_b = block * n_coh + n_coh // 2
        delta = ((dbin - 8) * d_f * t_b + (rate - 2) * d_r * (t_b * t_b // 2) + (1 << 31)) >> 32
        largest = max(largest, abs(delta))
    return largest


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    parser.add_argument("out")
    options = parser.parse_args()
    start = time.time()
    case = acq_scenario.read_case(options.case)
    fixed_sums, float_sums = acq_detector.partial_sums(case)
    det = acq_detector.detect(case, float_sums)
    fixed = acq_fixed.post(case, fixed_sums)
    os.makedirs(options.out, exist_ok=True)

    words = ((fixed["ps_i"] & 0xFFFF) | ((fixed["ps_q"] & 0xFFFF) << 16)).reshape(-1)
    np.savetxt(os.path.join(options.out, "partial.hex"), words, fmt="%08x")

    power, index = fixed["peaks"][0]
    drift = peak_drift(case, index >> 13, (index >> 9) & 15)
    with open(os.path.join(options.out, "drift.expect"), "w") as handle:
        handle.write("# written by dv/model/acq_drift.py from %s\n" % os.path.basename(options.case))
        handle.write("det_stat_mdb %d\n" % int(round(10000 * math.log10(det["statistic"]))))
        handle.write("det_hyp %d\ndet_bin %d\ndet_rate %d\n" % (det["hyp"], det["bin"], det["rate"]))
        handle.write("fix_floor %d\nfix_sat_mf %d\nfix_sat_cell %d\n" % (
            fixed["floor"], fixed["sat_mf"], fixed["sat_cell"]))
        for k, (value, field) in enumerate(fixed["peaks"]):
            handle.write("fix_peak_power%d %d\nfix_peak_index%d %d\n" % (k, value, k, field))
        handle.write("drift_hyp %d\n" % drift)
    stat_fixed = power / max(1, fixed["floor"])
    print("%s: %d partial sums, detector %.3f dB at (%d, %d, %d), bit-exact model %.3f dB at "
          "(%d, %d, %d), drift of the peak's cells %d hypotheses, %.0f s" % (
              os.path.basename(options.case), len(words), 10 * math.log10(det["statistic"]),
              det["hyp"], det["bin"], det["rate"], 10 * math.log10(max(stat_fixed, 1e-12)),
              index & 511, (index >> 9) & 15, index >> 13, drift, time.time() - start))
    return 0


if __name__ == "__main__":
    sys.exit(main())
