"""Model self-checks: the closed-form engine against the literal one."""
import dataclasses

import numpy as np

from . import codes
from .lane import correlate, scalar_correlate
from .nco import (BAND_L1, BAND_L5, BLOCK, Channel, Correction, NcoState, ScalarChannel, Schedule,
                  Segment, Target, signed, snapshot_values)


def random_target(rng, band):
    length = int(rng.choice([1023, 4092, 10230, 37])) if band == BAND_L5 else int(rng.choice([1023, 511, 4092]))
    secondary = codes.random_code(int(rng.integers(1, 40)), rng) if rng.random() < 0.5 else None
    return Target(band=band, code=codes.random_code(length, rng), secondary=secondary,
                  boc=bool(band == BAND_L1 and rng.random() < 0.5),
                  k_aid=int(rng.integers(0, 1 << 32)),
                  g_nom=int(rng.integers(1 << 36, 1 << 39)))


def random_schedule(rng, target, blocks):
    start_block = int(rng.integers(0, 1 << 20))
    state = NcoState(
        phase=signed(int(rng.integers(0, 1 << 62)) << 34, 96),
        freq_p=signed(int(rng.integers(-(1 << 58), 1 << 58)), 64),
        freq_o=signed(int(rng.integers(-(1 << 50), 1 << 50)), 64),
        rate_p=int(rng.integers(-(1 << 50), 1 << 50)),
        rate_o=int(rng.integers(-(1 << 40), 1 << 40)),
        jerk=int(rng.integers(-(1 << 31), 1 << 31)),
        code_seg=int(rng.integers(-(1 << 24), 1 << 24)),
        code_dll=int(rng.integers(-(1 << 20), 1 << 20)),
        period=int(rng.integers(0, 1 << 32)),
        chip=int(rng.integers(0, target.length)),
        frac=int(rng.integers(0, 1 << 40)),
        sec_index=int(rng.integers(0, max(target.sec_length, 1))),
        pn=int(rng.integers(0, 1 << 23)),
    )
    scale = 2 if target.band == BAND_L1 else 1
    segments = []
    for _ in range(int(rng.integers(0, 3))):
        sample = BLOCK * start_block + int(rng.integers(0, BLOCK * blocks))
        if rng.random() < 0.3:
            sample -= sample % BLOCK
        segments.append(Segment(start=(sample * scale) & ~1, freq=int(rng.integers(-(1 << 58), 1 << 58)),
                                rate=int(rng.integers(-(1 << 50), 1 << 50)),
                                jerk=int(rng.integers(-(1 << 31), 1 << 31)),
                                code=int(rng.integers(-(1 << 24), 1 << 24))))
    corrections = []
    for number in range(int(rng.integers(0, 3))):
        block = start_block + int(rng.integers(1, blocks))
        corrections.append(Correction(seq=number, run=int(rng.integers(0, 2)), block=block,
                                      dfreq=int(rng.integers(-(1 << 50), 1 << 50)),
                                      drate=int(rng.integers(-(1 << 40), 1 << 40)),
                                      dcode=int(rng.integers(-(1 << 20), 1 << 20)),
                                      visible_block=block - int(rng.integers(-1, 2))))
    return Schedule(start_block=start_block, state=state, segments=segments,
                    corrections=corrections, run=1)


def check_engines(seed, blocks=4):
    rng = np.random.default_rng(seed)
    band = BAND_L1 if seed % 2 == 0 else BAND_L5
    target = random_target(rng, band)
    schedule = random_schedule(rng, target, blocks)
    start = BLOCK * schedule.start_block
    stop = start + BLOCK * blocks
    spacing = (int(rng.integers(1, 16)), int(rng.integers(16, 32)))
    reference = ScalarChannel(target, schedule).run(stop + 64)
    channel = Channel(target, schedule)
    channel.integrate(stop + 64)
    carrier, replica, noise, epoch = channel.streams(start, stop)
    count = stop - start
    errors = []
    for name, mine, theirs in (("carrier", carrier, reference["carrier"][:count]),
                               ("replica", replica, reference["replica"][:count]),
                               ("noise", noise, reference["noise"][:count]),
                               ("epoch", epoch, reference["epoch"][:count])):
        if not np.array_equal(mine, theirs):
            where = int(np.nonzero(mine != theirs)[0][0])
            errors.append(f"{name} differs first at sample {start + where}")
    for offset in list(range(0, count, 97)) + [count - 1]:
        state, g_rate = channel.state_at(start + offset)
        expected, expected_rate = reference["states"][offset]
        if dataclasses.replace(state, pn=0) != dataclasses.replace(expected, pn=0) or g_rate != expected_rate:
            errors.append(f"state differs at sample {start + offset}")
            break
        if snapshot_values(state, g_rate, target, band) != snapshot_values(expected, expected_rate, target, band):
            errors.append("snapshot differs")
            break
    for block, context in channel.block_states.items():
        offset = BLOCK * block - start
        if 0 < offset < count and context.pn != reference["states"][offset][0].pn:
            errors.append(f"lfsr state differs at block {block}")
            break

    level = 30 if band == BAND_L1 else 15
    samples_i = rng.integers(-level, level + 1, size=count)
    samples_q = rng.integers(-level, level + 1, size=count)
    dumps = correlate(channel, samples_i, samples_q, start, spacing, 0, 1, last=stop)
    expected = scalar_correlate(target, reference, samples_i, samples_q, start, spacing, stop)
    if len(dumps) != len(expected):
        errors.append(f"{len(dumps)} dumps, expected {len(expected)}")
    for dump, (index, period, sums) in zip(dumps, expected):
        if dump.index != index or dump.period != period or dump.sums != sums:
            errors.append(f"dump at {index} differs")
    return errors


def check_closed_form(seed):
    """Open-loop prediction over 1 s against the exact polynomial."""
    rng = np.random.default_rng(seed)
    rate_hz = float(rng.uniform(-1.0, 1.0))
    doppler = float(rng.uniform(-5000, 5000))
    sample_rate = 20.46e6
    steps = int(sample_rate)
    freq = round(doppler / sample_rate * 2 ** 64)
    rate = round(rate_hz / sample_rate ** 2 * 2 ** 72)
    phase_nco = steps * freq + steps * (steps - 1) // 2 * (rate >> 8)
    exact = doppler * steps / sample_rate + 0.5 * rate_hz * (steps / sample_rate) ** 2
    return abs(phase_nco / 2 ** 64 - exact)


def check_tracker(name):
    """The block-by-block tracker against the whole-run correlator on a lane case."""
    from .lanecase import CASES
    from .tracker import TrackedChannel

    case, _ = CASES[name]()
    _, samples_i, samples_q, dumps, snaps = case.build()
    tracked = TrackedChannel(case.channel_id, case.target, case.schedule, case.spacing)
    epochs = {}
    for number, count in case.epochs:
        sample = count >> 1 if case.target.band == BAND_L1 else count
        epochs.setdefault(sample >> 10, []).append((number, sample))
    for block in range(case.first_block, case.first_block + case.blocks):
        offset = BLOCK * (block - case.first_block)
        tracked.process(block, samples_i[offset:offset + BLOCK], samples_q[offset:offset + BLOCK],
                        block not in case.invalid_blocks, epochs.get(block, ()))
    errors = []
    mine = [(dump.index, dump.period, dump.sums, dump.flags) for dump in tracked.dumps]
    theirs = [(dump.index, dump.period, dump.sums, dump.flags) for dump in dumps]
    if mine != theirs:
        errors.append(f"tracker dumps differ ({len(mine)} against {len(theirs)})")
    if [snap.pack() for snap in tracked.snapshots] != [snap.pack() for snap in snaps]:
        errors.append("tracker snapshots differ")
    return errors


def check_loop_examples():
    """Figures the tracking-loop section gives."""
    import math

    from .loop import CORDIC_ANGLES, LOG_TABLE, coefficients, log_db

    errors = []
    if log_db(20) != 3330:
        errors.append(f"Lg(20) = {log_db(20)}, expected 3330")
    angles = tuple(round(math.atan(2.0 ** -index) / (2 * math.pi) * 2 ** 24) for index in range(16))
    if angles != CORDIC_ANGLES:
        errors.append("CORDIC angle table differs from atan(2^-i)")
    table = tuple(round(256 * 10 * math.log10(1 + index / 64)) for index in range(64))
    if table != LOG_TABLE:
        errors.append("log table differs from 10 log10(1 + f/64)")
    fields = coefficients(2.677, 1.0, 0.1, 0.02, 20.46e6, 1.0)
    example = dict(pp=(1802689006, 12), pi=(1804420078, 17), pr=(1147505205, 31), ff=(1174512601, 13),
                   fr=(1285128835, 29), dp=(1408750617, 33))
    for name, (value, shift) in example.items():
        mine = fields["k_" + name] / 2 ** fields["s_" + name]
        if abs(mine - value / 2 ** shift) > 1e-5 * abs(value / 2 ** shift):
            errors.append(f"K_{name.upper()} {mine} differs from the example {value / 2 ** shift}")
    return errors


def main():
    failures = 0
    for seed in range(12):
        errors = check_engines(seed)
        if errors:
            failures += 1
            print(f"seed {seed}: " + "; ".join(errors))
    from .lanecase import CASES
    for name in CASES:
        errors = check_lane_case(name) + check_tracker(name)
        if errors:
            failures += 1
            print(f"lane case {name}: " + "; ".join(errors))
    errors = check_loop_examples()
    if errors:
        failures += 1
        print("loop examples: " + "; ".join(errors))
    errors = check_stats_windows()
    if errors:
        failures += 1
        print("statistics windows: " + "; ".join(errors))
    errors = check_cascade_fits()
    if errors:
        failures += 1
        print("cascaded overflows: " + "; ".join(errors))
    worst = max(check_closed_form(seed) for seed in range(8))
    print(f"prediction integration over 1 s: worst error {worst:.2e} cycle")
    if worst > 0.01:
        failures += 1
    print("SELFTEST: " + ("PASS" if failures == 0 else "FAIL"))
    return 1 if failures else 0


def check_lane_case(name):
    """A lane case's dumps and snapshots against the literal engine."""
    from .lanecase import CASES

    case, _ = CASES[name]()
    channel, samples_i, samples_q, dumps, snaps = case.build()
    reference = ScalarChannel(case.target, case.schedule).run(case.last_sample + 64)
    expected = scalar_correlate(case.target, reference, samples_i, samples_q, case.first_sample,
                                case.spacing, case.last_sample)
    errors = []
    if [(dump.index, dump.period, dump.sums) for dump in dumps] != expected:
        errors.append("dumps differ")
    for dump in dumps:
        state, _ = reference["states"][dump.index - case.first_sample]
        if (dump.freq_o, dump.rate_o, dump.code_dll) != (state.freq_o, state.rate_o, state.code_dll):
            errors.append(f"offset part of the dump at {dump.index} differs")
    for snap in snaps:
        offset = snap.index - case.first_sample
        state, g_rate = reference["states"][offset]
        values = snapshot_values(state, g_rate, case.target, case.target.band)
        mine = {key: getattr(snap, key) for key in values}
        if mine != values:
            errors.append(f"snapshot at {snap.index} differs")
    for block, context in channel.block_states.items():
        offset = BLOCK * block - case.first_sample
        if offset in reference["block_entry"] and context != reference["block_entry"][offset]:
            errors.append(f"context of block {block} differs")
            break
    for block in range(case.first_block, case.first_block + case.blocks):
        offset = BLOCK * block - case.first_sample
        if channel.state_at(BLOCK * block) != reference["states"][offset]:
            errors.append(f"state at the start of block {block} differs")
            break
    return errors



def check_stats_windows():
    """Statistics windows against a sample-by-sample sum, with gaps and a file end inside a window."""
    from .stats import window

    rng = np.random.default_rng(5)
    words = rng.integers(0, 512, 20000).astype(np.int64)
    errors = []
    for start, log2, gaps in ((0, 12, ()), (8192, 12, ((9000, 9100),)), (16384, 13, ((16384, 16390),))):
        present = missing = sum_i = sum_q = sum_ii = sum_qq = sum_iq = 0
        hist_i = [0] * 16
        hist_q = [0] * 16
        for count in range(start, start + (1 << log2)):
            word = int(words[count]) if count < len(words) else 0
            if not word >> 8 & 1 or any(first <= count <= last for first, last in gaps):
                missing += 1
                continue
            code_i = (word >> 4 & 15) - (16 if word >> 7 & 1 else 0)
            code_q = (word & 15) - (16 if word >> 3 & 1 else 0)
            present += 1
            sum_i += 2 * code_i + 1
            sum_q += 2 * code_q + 1
            sum_ii += (2 * code_i + 1) ** 2
            sum_qq += (2 * code_q + 1) ** 2
            sum_iq += (2 * code_i + 1) * (2 * code_q + 1)
            hist_i[code_i + 8] += 1
            hist_q[code_q + 8] += 1
        mask = 0xFFFFFFFF
        literal = [start & mask, start >> 32, present, missing, sum_i & mask, sum_q & mask, sum_ii, sum_qq,
                   sum_iq & mask, (sum_iq >> 32) & mask] + hist_i + hist_q
        if window(words, start, log2, gaps) != literal:
            errors.append(f"window at {start} differs from the literal sums")
    return errors


def check_cascade_fits():
    """Filled runs planted in a window are placed again from its bank words, and a changed word fits none."""
    from .stats import cascade_fits, window

    rng = np.random.default_rng(7)
    words = (1 << 8) | rng.integers(0, 256, 20000).astype(np.int64)
    errors = []
    for runs in ([(5000, 5286), (5303, 5320)], [(6100, 6404)]):
        filled = sum(last - first + 1 for first, last in runs)
        overflow = (runs[0][0] - 16, runs[0][0] + 300, filled)
        seen = window(words, 4096, 12, runs)
        if runs not in cascade_fits(words, 4096, 12, [], overflow, seen):
            errors.append(f"runs {runs} not placed again")
        seen[10] += 1
        seen[11] -= 1
        if cascade_fits(words, 4096, 12, [], overflow, seen):
            errors.append(f"runs {runs} placed in a changed window")
    return errors
