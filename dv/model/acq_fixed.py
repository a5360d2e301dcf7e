#!/usr/bin/env python3
"""Bit-exact acquisition model: matched filter scaling, dechirp and DFT with the
twiddle table, coherent and non-coherent cells, noise floor and peak list, as
the interface specification defines them."""

import math

import numpy as np

import acq_detector
import acq_scenario

HYP = 512


def round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


TWIDDLE_COS = np.array([round_away(16384 * math.cos(2 * math.pi * t / 1024))
                        for t in range(1024)], dtype=np.int64)
TWIDDLE_SIN = np.array([round_away(16384 * math.sin(2 * math.pi * t / 1024))
                        for t in range(1024)], dtype=np.int64)


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def sat16(value):
    clamped = np.clip(value, -32768, 32767)
    return clamped, int(np.count_nonzero(clamped != value))


def search(case, x, r):
    _, _, ms_len, total_ms = acq_scenario.search_constants(case)
    return post(case, acq_detector.correlations(x, r, ms_len, total_ms))


def post(case, a):
    """The block's search from the unscaled partial sums A[g, h]."""
    q, _, _, total_ms = acq_scenario.search_constants(case)
    n_log2 = max(3, min(7, case["coh_log2"]))
    n_coh = 1 << n_log2
    blocks = total_ms // n_coh
    a_i = np.rint(a.real).astype(np.int64)
    a_q = np.rint(a.imag).astype(np.int64)

    # matched filter scaling
    shift = case["mf_shift"]
    if shift:
        a_i = (a_i + (1 << (shift - 1))) >> shift
        a_q = (a_q + (1 << (shift - 1))) >> shift
    ps_i, sat_i = sat16(a_i)
    ps_q, sat_q = sat16(a_q)
    sat_mf = sat_i + sat_q

    # per-millisecond steps
    u = (case["bin"] & 0xFFFFFFFF) * q
    rate_step = case["rate_step"]
    rho = (rate_step * q * q) >> 24
    kaid = case["kaid"]
    d_f = signed32((u * kaid) >> 53)
    d_r = signed32((rho * kaid) >> 53)

    bins = np.arange(16, dtype=object) - 8
    rates = np.arange(4, dtype=object) - 2
    sat_cell = 0
    noncoh = np.zeros((4, 16, HYP), dtype=np.int64)
    hyp = np.arange(HYP)
    for b in range(blocks):
        z_i = np.zeros((4, 16, HYP), dtype=np.int64)
        z_q = np.zeros((4, 16, HYP), dtype=np.int64)
        for k in range(n_coh):
            g = b * n_coh + k
            phase = np.array([[(int(bins[d]) * u * k + int(rates[rr]) * rho * (g * (g + 1) // 2))
                               & ((1 << 48) - 1) for d in range(16)] for rr in range(4)],
                             dtype=object)
            t = np.array([[((int(phase[rr, d]) + (1 << 37)) >> 38) & 1023 for d in range(16)]
                          for rr in range(4)], dtype=np.int64)
            c = TWIDDLE_COS[t][:, :, None]
            s = TWIDDLE_SIN[t][:, :, None]
            v_i = (ps_i[g][None, None, :] * c + ps_q[g][None, None, :] * s + (1 << 13)) >> 14
            v_q = (ps_q[g][None, None, :] * c - ps_i[g][None, None, :] * s + (1 << 13)) >> 14
            if k == 0:
                z_i, n1 = sat16(v_i)
                z_q, n2 = sat16(v_q)
            else:
                z_i, n1 = sat16(z_i + v_i)
                z_q, n2 = sat16(z_q + v_q)
            sat_cell += n1 + n2
        power = (z_i * z_i + z_q * z_q) >> 6
        t_b = b * n_coh + n_coh // 2
        x_b = d_f * t_b
        y_b = d_r * (t_b * t_b // 2)
        for rr in range(4):
            for d in range(16):
                delta = ((d - 8) * x_b + (rr - 2) * y_b + (1 << 31)) >> 32
                source = hyp - delta
                ok = (source >= 0) & (source < HYP)
                add = np.zeros(HYP, dtype=np.int64)
                add[ok] = power[rr, d, source[ok]]
                if b == 0:
                    noncoh[rr, d] = add
                else:
                    total = noncoh[rr, d] + add
                    sat_cell += int(np.count_nonzero(total > 0xFFFFFFFF))
                    noncoh[rr, d] = np.minimum(total, 0xFFFFFFFF)

    # scan in map order: beat (16 r + d) * 128 + h / 4, cell h % 4
    scan = noncoh.reshape(-1)
    floor = int(scan.sum()) >> 15
    order = np.argsort(-scan, kind="stable")[:8]
    peaks = []
    for flat in order:
        value = int(scan[flat])
        if value == 0:
            peaks.append((0, 0))
            continue
        rr, rest = divmod(int(flat), 16 * HYP)
        d, h = divmod(rest, HYP)
        peaks.append((value, h | (d << 9) | (rr << 13)))
    while len(peaks) < 8:
        peaks.append((0, 0))
    return dict(floor=floor, peaks=peaks, sat_mf=sat_mf, sat_cell=sat_cell, ps_i=ps_i,
                ps_q=ps_q, noncoh=noncoh)
