#!/usr/bin/env python3
"""Floating-point acquisition detector.

It starts from the same 4-bit band samples as the block (40.92 Msps), wipes
each one with the exact phase of the slot's NCO, sums the windows of two
samples per chip, correlates with the code at the window centre over the
block's 512 hypotheses, and dechirps, transforms and adds power over the same
rates, bins, N and M, all in double precision. The code drift of the
non-coherent cells is computed from the bin frequency and rate. Its statistic
is the largest non-coherent cell over the mean of all cells.
"""

import argparse
import math

import numpy as np

import acq_scenario

HYPOTHESES = 512


def correlations(x, r, ms_len, total_ms):
    """A[g, h] = sum over ms g of x[j] r[j - h] for integer samples, with r = 0
    before the start."""
    return Correlator(ms_len, exact=True).run(x[:total_ms * ms_len], r)


class Correlator:
    """Partial sums of successive milliseconds, keeping the replica history.

    Each millisecond is one cross-correlation by FFT. Integer inputs give
    integer sums, which are rounded back and checked to lie within 0.01 of an
    integer, so the block's sums stay exact."""

    def __init__(self, ms_len, exact=False):
        self.ms_len = ms_len
        self.exact = exact
        self.size = 1 << int(math.ceil(math.log2(ms_len + HYPOTHESES - 1)))
        self.history = np.zeros(HYPOTHESES - 1)

    def run(self, x, r):
        ms_len = self.ms_len
        count = len(x) // ms_len
        padded = np.concatenate([self.history, r.astype(np.float64)])
        starts = np.arange(count) * ms_len
        windows = padded[starts[:, None] + np.arange(ms_len + HYPOTHESES - 1)[None, :]]
        samples = np.asarray(x, dtype=np.complex128)[:count * ms_len].reshape(count, ms_len)
        spectrum = (np.conj(np.fft.fft(np.conj(samples), self.size, axis=1)) *
                    np.fft.fft(windows, self.size, axis=1))
        lags = np.fft.ifft(spectrum, axis=1)[:, :HYPOTHESES]
        out = lags[:, ::-1]
        if self.exact:
            rounded = np.rint(out.real) + 1j * np.rint(out.imag)
            error = np.max(np.abs(out - rounded)) if out.size else 0.0
            if error > 0.01:
                raise ArithmeticError("partial sums %.3g away from integers" % error)
            out = rounded
        self.history = padded[len(padded) - (HYPOTHESES - 1):]
        return out


def hypotheses_grid(case):
    """Bin frequencies (cycles per ms) and rates (cycles per ms squared)."""
    q, _, _, _ = acq_scenario.search_constants(case)
    bins = (np.arange(16) - 8) * case["bin"] * 2.0 ** -48 * q
    rates = (np.arange(4) - 2) * case["rate_step"] * 2.0 ** -72 * q * q
    return bins, rates


def detect(case, partial):
    """Dechirp, DFT and non-coherent sums of the partial sums A[g, h]."""
    _, _, _, total_ms = acq_scenario.search_constants(case)
    n_coh = 1 << max(3, min(7, case["coh_log2"]))
    blocks = total_ms // n_coh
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
    rate, dbin, h = np.unravel_index(np.argmax(noncoh), noncoh.shape)
    return dict(statistic=noncoh.max() / floor, hyp=int(h), bin=int(dbin), rate=int(rate),
                floor=floor, peak=noncoh.max(), cells=noncoh)


def partial_sums(case, chunk_ms=16):
    """Partial sums of the block (integers, before scaling) and of the
    floating-point front end, from the case's band samples."""
    _, _, ms_len, total_ms = acq_scenario.search_constants(case)
    stream = acq_scenario.SearchStream(case)
    block = Correlator(ms_len, exact=True)
    floating = Correlator(ms_len)
    fixed_parts = []
    float_parts = []
    done = 0
    while done < total_ms:
        ms = min(chunk_ms, total_ms - done)
        run = stream.run(ms)
        x = run["x_i"].astype(np.float64) + 1j * run["x_q"].astype(np.float64)
        fixed_parts.append(block.run(x, run["rep"]))
        float_parts.append(floating.run(run["x_float"], run["rep_float"]))
        done += ms
    return np.concatenate(fixed_parts), np.concatenate(float_parts)


def run_case(path):
    case = acq_scenario.read_case(path)
    fixed, floating = partial_sums(case)
    return case, fixed, detect(case, floating)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("case")
    options = parser.parse_args()
    _, _, result = run_case(options.case)
    print("statistic %.4f (%.3f dB) at hypothesis %d, bin %d, rate %d" % (
        result["statistic"], 10 * math.log10(result["statistic"]), result["hyp"],
        result["bin"], result["rate"]))


if __name__ == "__main__":
    main()
