#!/usr/bin/env python3
"""DLL settling error near zero Doppler on the model's bit-exact correlator."""
import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cpg_model import codes  # noqa: E402
from cpg_model.lane import correlate, flag  # noqa: E402
from cpg_model.nco import (BAND_L1, BAND_L5, BLOCK, FRAC_W, HALF_CHIP, REPLICA_ONE, Channel,  # noqa: E402
                           Schedule, Target)
from cpg_model.signal import (CHIP_RATE, TRACK_RATE, Satellite, aiding_ratio, band_samples,  # noqa: E402
                              nominal_code_rate, tracking_stream, truth_state)
from cpg_model.topcase import SPACING  # noqa: E402

LIMIT = 0.01
START_BLOCK = 2
BAND_NAMES = {BAND_L1: "L1", BAND_L5: "L5"}


class SweepChannel(Channel):
    """A channel whose streams are kept for reuse, optionally with a hard-limited replica."""

    def __init__(self, target, schedule, hard):
        super().__init__(target, schedule)
        self.hard = hard
        self.held = {}

    def streams(self, first, last):
        if (first, last) not in self.held:
            carrier, replica, noise, epoch = super().streams(first, last)
            if self.hard:
                replica = self.centre_replica(first, last)
            self.held[(first, last)] = (carrier, replica, noise, epoch)
        return self.held[(first, last)]

    def centre_replica(self, first, last):
        """32 times the code at C(m), so each sample is all one chip or the other."""
        replica = np.zeros(last - first, dtype=np.int64)
        lo = max(first, self.start)
        _, chip, frac, _ = self.code_positions(np.arange(lo, last, dtype=np.int64))
        value = codes.chip_values(self.target.code)[chip]
        if self.target.boc:
            value = np.where(frac >= HALF_CHIP, -value, value)
        replica[lo - first:] = REPLICA_ONE * value
        return replica


def make_satellite(band, delay, doppler, cn0):
    """Signal whose code delay is delay tracking samples past a whole chip."""
    per_sample = CHIP_RATE[band] / TRACK_RATE[band]
    if band == BAND_L1:
        code = codes.ca_code(1)
    else:
        code = codes.random_code(10230, np.random.default_rng(5))
    return Satellite(band=band, code=code, code_phase=100.0 + delay * per_sample, doppler=doppler,
                     cn0=cn0)


def tracking_samples(satellite, first, count, window, seed):
    """Tracking stream from tracking sample first on, with the same noise for every delay."""
    scale = 2 if satellite.band == BAND_L1 else 1
    codes_i, codes_q = band_samples([satellite], scale * first, scale * count, np.random.default_rng(seed),
                                    window=window)
    return tracking_stream(codes_i, codes_q, satellite.band)


def discriminator(dumps):
    """Mean of (|E| - |L|) / (|E| + |L|) over the full dumps."""
    values = []
    for dump in dumps:
        if dump.flags & flag("PARTIAL"):
            continue
        early = np.hypot(*dump.sums[1])
        late = np.hypot(*dump.sums[3])
        values.append((early - late) / (early + late) if early + late else 0.0)
    if not values:
        raise SystemExit("no full dump")
    return float(np.mean(values))


def zero_crossing(offsets, values):
    """Replica offset where the discriminator falls through zero, nearest to the truth."""
    best = None
    for index in range(len(offsets) - 1):
        low, high = values[index], values[index + 1]
        if low >= 0 > high or low > 0 >= high:
            share = low / (low - high)
            crossing = offsets[index] + share * (offsets[index + 1] - offsets[index])
            if best is None or abs(crossing) < abs(best):
                best = crossing
    return best


def settle(band, doppler, hard, arguments):
    """Settling error in chips for each true delay, in 1/steps of a tracking sample."""
    steps = arguments.steps
    reach = arguments.reach
    per_sample = CHIP_RATE[band] / TRACK_RATE[band]
    near, far = SPACING[band]
    first = BLOCK * START_BLOCK
    count = int(TRACK_RATE[band] * arguments.ms / 1000)
    last = first + count
    k_aid, g_nom = aiding_ratio(band), nominal_code_rate(band)

    samples = {}
    for step in range(steps):
        satellite = make_satellite(band, (step + arguments.shift) / steps, doppler, arguments.cn0)
        samples[step] = tracking_samples(satellite, first, count, arguments.window, arguments.seed)

    # one replica channel per absolute delay, shared by every true delay within reach
    curves = {step: {} for step in range(steps)}
    for replica_step in range(-reach, steps + reach):
        satellite = make_satellite(band, (replica_step + arguments.shift) / steps, doppler, arguments.cn0)
        target = Target(band=band, code=satellite.code, k_aid=k_aid, g_nom=g_nom)
        state = truth_state(satellite, first, k_aid, g_nom)
        channel = SweepChannel(target, Schedule(start_block=START_BLOCK, state=state), hard)
        channel.integrate(last + far + BLOCK)
        for step in range(max(0, replica_step - reach), min(steps, replica_step + reach + 1)):
            samples_i, samples_q = samples[step]
            dumps = correlate(channel, samples_i, samples_q, first, (near, far), 0, 0)
            curves[step][replica_step - step] = discriminator(dumps)

    errors = []
    for step in range(steps):
        offsets = sorted(curves[step])
        crossing = zero_crossing([offset / steps for offset in offsets],
                                 [curves[step][offset] for offset in offsets])
        errors.append(None if crossing is None else crossing * per_sample)
    return errors


def sweep_options(parser):
    """The sweep's settings, shared with the run on the correlator lanes."""
    parser.add_argument("--steps", type=int, default=16, help="true delays per tracking sample")
    parser.add_argument("--reach", type=int, default=9, help="replica offsets each side, in steps")
    parser.add_argument("--ms", type=float, default=5.0, help="samples per delay, milliseconds")
    parser.add_argument("--cn0", type=float, default=70.0, help="dB-Hz")
    parser.add_argument("--window", type=float, default=1.0, help="front-end window, band samples")
    parser.add_argument("--seed", type=int, default=11)
    parser.add_argument("--shift", type=float, default=0.0,
                        help="added to every delay, in steps (0.25 puts the edges 1/64 sample off the weight grid)")
    return parser


def main():
    parser = sweep_options(argparse.ArgumentParser(description=__doc__.splitlines()[0]))
    parser.add_argument("--doppler", type=float, nargs="+", default=[0.0, 2.0], help="Hz")
    parser.add_argument("--verbose", action="store_true", help="print every delay")
    arguments = parser.parse_args()

    failures = 0
    for band in (BAND_L1, BAND_L5):
        for doppler in arguments.doppler:
            for hard in (False, True):
                errors = settle(band, doppler, hard, arguments)
                name = f"{BAND_NAMES[band]} {doppler:g} Hz {'hard-limited' if hard else 'weighted'}"
                if arguments.verbose:
                    print(f"bias: {name}: " + " ".join("none" if error is None else f"{error:+.4f}"
                                                       for error in errors))
                if any(error is None for error in errors):
                    print(f"bias: {name}: no zero crossing within reach")
                    failures += 1
                    continue
                worst = max(abs(error) for error in errors)
                mean = float(np.mean(errors))
                if hard:
                    verdict = "caught" if worst >= LIMIT else "NOT CAUGHT"
                    failures += worst < LIMIT
                else:
                    verdict = "pass" if worst < LIMIT else "FAIL"
                    failures += worst >= LIMIT
                print(f"bias: {name}: worst {worst:.4f} chip, mean {mean:+.4f} chip, "
                      f"limit {LIMIT} chip, {verdict}")
    print("BIAS: PASS" if failures == 0 else f"BIAS: FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
