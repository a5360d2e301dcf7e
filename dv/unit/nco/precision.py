#!/usr/bin/env python3
"""Open-loop carrier NCO precision over one second against the exact polynomial.

We integrate a prediction segment with the NCO rules (block-wise closed form in
integers) and compare the phase with the continuous polynomial it stands for.
The first blocks are also stepped sample by sample to show that the closed form
is exact.
"""
import argparse
from fractions import Fraction
import sys

BLOCK = 1024
MASK64 = (1 << 64) - 1
MASK96 = (1 << 96) - 1


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def segment_words(fs, doppler_hz, rate_hz_s, jerk_hz_s2):
    """Segment fields at the start sample, rate centred on the first block."""
    block_s = Fraction(BLOCK) / fs
    jerk_per_block = Fraction(jerk_hz_s2) * block_s / (fs * fs)
    rate = Fraction(rate_hz_s) / (fs * fs) + jerk_per_block / 2
    freq = Fraction(doppler_hz) / fs
    return (round(freq * 2**64), round(rate * 2**72), round(jerk_per_block * 2**72))


def step_block(state, samples):
    phase, freq, rate = state
    step = rate >> 8
    n = samples
    phase = (phase + n * freq + n * (n - 1) // 2 * step) & MASK96
    freq = signed(freq + n * step, 64)
    return phase, freq, rate


def step_samples(state, samples):
    phase, freq, rate = state
    for _ in range(samples):
        phase = (phase + freq) & MASK96
        freq = signed(freq + (rate >> 8), 64)
    return phase, freq, rate


def run(band, fs, doppler, rate_hz_s, jerk, seconds):
    freq, rate, jerk_word = segment_words(Fraction(fs), doppler, rate_hz_s, jerk)
    state = (0, freq, rate)
    check = state
    blocks = int(fs * seconds) // BLOCK
    worst = 0.0
    for block in range(blocks):
        if block:
            state = (state[0], state[1], state[2] + jerk_word)
            check = (check[0], check[1], check[2] + jerk_word)
        if block < 3:
            check = step_samples(check, BLOCK)
        state = step_block(state, BLOCK)
        if block < 3 and check != state:
            print("%s: closed form differs from per-sample steps at block %d" % (band, block))
            return None
        samples = (block + 1) * BLOCK
        t = samples / fs
        exact = doppler * t + rate_hz_s * t * t / 2 + jerk * t**3 / 6
        nco = signed(state[0], 96) / 2**64
        worst = max(worst, abs(nco - exact))
    return worst


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--seconds", type=float, default=1.0)
    args = parser.parse_args()

    limit = 0.01
    cases = [
        ("L1", 20.46e6, 4321.5, 100.0, 6.0),
        ("L1", 20.46e6, -2000.0, -35.0, -0.5),
        ("L5", 40.92e6, 3210.25, 80.0, 6.0),
    ]
    ok = True
    for band, fs, doppler, rate, jerk in cases:
        worst = run(band, fs, doppler, rate, jerk, args.seconds)
        if worst is None:
            ok = False
            continue
        print("%s doppler %.2f Hz rate %.1f Hz/s jerk %.1f Hz/s^2: worst phase error %.6f cycle"
              % (band, doppler, rate, jerk, worst))
        if worst >= limit:
            ok = False
    print("precision check: %s" % ("PASS" if ok else "FAIL"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
