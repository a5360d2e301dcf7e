#!/usr/bin/env python3
"""Floating-point acquisition detector.

It searches the same decimated samples and replica as the block, over the same
hypotheses, rates, bins, N and M, in double precision: exact correlations, no
scaling or saturation, exact dechirp and DFT phases, unshifted power, and the
code drift computed from the bin frequency and rate. Its statistic is the
largest non-coherent cell over the mean of all cells.
"""

import argparse
import math

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

import acq_scenario

HYPOTHESES = 512


def correlations(x, r, ms_len, total_ms):
    """A[g, h] = sum over ms g of x[j] r[j - h], with r = 0 before the start."""
    padded = np.concatenate([np.zeros(HYPOTHESES - 1), r.astype(np.float64)])
    out = np.zeros((total_ms, HYPOTHESES), dtype=np.complex128)
    for g in range(total_ms):
        rs = padded[g * ms_len:g * ms_len + ms_len + HYPOTHESES - 1]
        windows = sliding_window_view(rs, ms_len)[::-1]
        out[g] = windows @ x[g * ms_len:(g + 1) * ms_len]
    return out


def hypotheses_grid(case):
    """Bin frequencies (cycles per ms) and rates (cycles per ms squared)."""
    q, _, _, _ = acq_scenario.search_constants(case)
    bins = (np.arange(16) - 8) * case["bin"] * 2.0 ** -48 * q
    rates = (np.arange(4) - 2) * case["rate_step"] * 2.0 ** -72 * q * q
    return bins, rates


def detect(case, x, r, partial=None):
    q, _, ms_len, total_ms = acq_scenario.search_constants(case)
    n_coh = 1 << max(3, min(7, case["coh_log2"]))
    blocks = total_ms // n_coh
    if partial is None:
        partial = correlations(x, r, ms_len, total_ms)
    bins, rates = hypotheses_grid(case)
    kaid = case["kaid"] * 2.0 ** -38
    hyp = np.arange(HYPOTHESES)
    noncoh = np.zeros((4, 16, HYPOTHESES))
    for b in range(blocks):
        g = b * n_coh + np.arange(n_coh)
        k = np.arange(n_coh)
        phase = (bins[None, None, :] * k[:, None, None] +
                 rates[None, :, None] * (g * (g + 1) / 2.0)[:, None, None])
        twiddle = np.exp(-2j * np.pi * phase)
        coherent = np.einsum("kh,krd->rdh", partial[b * n_coh:(b + 1) * n_coh], twiddle)
        power = np.abs(coherent) ** 2
        t = b * n_coh + n_coh / 2.0
        for ri in range(4):
            for di in range(16):
                drift = 2.0 * kaid * (bins[di] * t + rates[ri] * t * t / 2.0)
                delta = int(math.floor(drift + 0.5))
                source = hyp - delta
                ok = (source >= 0) & (source < HYPOTHESES)
                noncoh[ri, di, ok] += power[ri, di, source[ok]]
    floor = noncoh.mean()
    flat = np.argmax(noncoh)
    rate, dbin, h = np.unravel_index(flat, noncoh.shape)
    return dict(statistic=noncoh.max() / floor, hyp=int(h), bin=int(dbin), rate=int(rate),
                floor=floor, peak=noncoh.max())


def run_case(path):
    case = acq_scenario.read_case(path)
    q, _, _, total_ms = acq_scenario.search_constants(case)
    offset = 1024 * case["start_block"] - case["first_index"]
    stream_i, stream_q = acq_scenario.tracking_stream(case, offset, total_ms * q)
    xi, xq, r = acq_scenario.front_end(case, stream_i, stream_q)
    x = xi.astype(np.float64) + 1j * xq.astype(np.float64)
    return case, x, r, detect(case, x, r)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    options = parser.parse_args()
    _, _, _, result = run_case(options.case)
    print("statistic %.4f (%.3f dB) at hypothesis %d, bin %d, rate %d" % (
        result["statistic"], 10 * math.log10(result["statistic"]), result["hyp"],
        result["bin"], result["rate"]))


if __name__ == "__main__":
    main()
