"""Front-end I/Q statistics: band files for the tests and the expected windows."""
import json
import os

import numpy as np

from .signal import quantize

BANDS = ("l1", "l5")
# Bank words in register order: STATS_SEQ to STATS_SUM_IQ_HI, then the two histograms
FIELDS = ("seq", "start_lo", "start_hi", "present", "missing", "sum_i", "sum_q", "sum_ii", "sum_qq",
          "sum_iq_lo", "sum_iq_hi") + tuple(f"hist_i{j}" for j in range(16)) + tuple(f"hist_q{j}" for j in range(16))
BANK_WORDS = len(FIELDS)
LOG2_MIN = 12
LOG2_MAX = 24

# Offset, gain, I/Q crosstalk and noise of each band's test signal, in level units
SHAPE = {"l1": dict(dc_i=1.5, dc_q=-2.25, gain_i=1.0, gain_q=0.8, cross=0.3, sigma=5.5),
         "l5": dict(dc_i=-3.0, dc_q=0.75, gain_i=1.3, gain_q=1.0, cross=-0.2, sigma=4.0)}


def band_words(rng, counts, shape, gaps):
    """Band-file words (valid in bit 8, I code in bits 7:4, Q code in bits 3:0) of a skewed noise signal."""
    noise_i = rng.normal(0.0, shape["sigma"], counts)
    noise_q = rng.normal(0.0, shape["sigma"], counts)
    level_i = shape["dc_i"] + shape["gain_i"] * noise_i
    level_q = shape["dc_q"] + shape["gain_q"] * (noise_q + shape["cross"] * noise_i)
    codes_i = quantize(level_i) & 15
    codes_q = quantize(level_q) & 15
    valid = np.ones(counts, dtype=np.int64)
    for first, length in gaps:
        valid[first:first + length] = 0
    return (valid << 8) | (codes_i << 4) | codes_q


def write_band_files(build, folder, counts, seed, with_gaps=True):
    """Band files with offsets, imbalance and runs of missing samples on every band of the build."""
    os.makedirs(folder, exist_ok=True)
    rng = np.random.default_rng(seed)
    description = dict(build=build, seed=seed, counts=counts, bands={})
    for band in BANDS[:2 if build == "l1l5" else 1]:
        gaps = []
        for _ in range(counts // 4000 if with_gaps else 0):
            first = int(rng.integers(0, counts))
            gaps.append((first, int(rng.choice([1, 2, 3, 17, 64, 300]))))
        words = band_words(rng, counts, SHAPE[band], gaps)
        with open(os.path.join(folder, f"band_{band}.hex"), "w") as handle:
            handle.write("\n".join(format(int(word), "03x") for word in words))
            handle.write("\n")
        description["bands"][band] = dict(shape=SHAPE[band], gaps=gaps)
    with open(os.path.join(folder, "stats.json"), "w") as handle:
        json.dump(description, handle, indent=1)
    print(f"stats band files ({build}): {counts} counts")
    return 0


def read_band(path):
    with open(path) as handle:
        return np.array([int(word, 16) for word in handle.read().split()], dtype=np.int64)


def window(words, start, log2, gaps=()):
    """Bank words (without STATS_SEQ) of the window of 2^log2 counts from start.

    Counts past the end of the band file are missing, as the testbench drives
    them with valid low. gaps are (first, last) count ranges the core filled.
    """
    size = 1 << log2
    counts = start + np.arange(size, dtype=np.int64)
    word = np.zeros(size, dtype=np.int64)
    inside = counts < len(words)
    word[inside] = words[counts[inside]]
    present = ((word >> 8) & 1) == 1
    for first, last in gaps:
        present &= ~((counts >= first) & (counts <= last))
    code_i = (word >> 4) & 15
    code_q = word & 15
    code_i = np.where(code_i >= 8, code_i - 16, code_i)[present]
    code_q = np.where(code_q >= 8, code_q - 16, code_q)[present]
    level_i = 2 * code_i + 1
    level_q = 2 * code_q + 1
    sum_iq = int(np.sum(level_i * level_q))
    mask = 0xFFFFFFFF
    result = [start & mask, start >> 32, int(present.sum()), size - int(present.sum()),
              int(level_i.sum()) & mask, int(level_q.sum()) & mask, int(np.sum(level_i * level_i)),
              int(np.sum(level_q * level_q)), sum_iq & mask, (sum_iq >> 32) & mask]
    result += [int(np.count_nonzero(code_i == j - 8)) for j in range(16)]
    result += [int(np.count_nonzero(code_q == j - 8)) for j in range(16)]
    return result


def columns(words, counts, gaps=()):
    """What each count adds to a window when present: presence, I, Q, I^2, Q^2, I*Q and both histograms."""
    word = np.zeros(len(counts), dtype=np.int64)
    inside = (counts >= 0) & (counts < len(words))
    word[inside] = words[counts[inside]]
    present = (((word >> 8) & 1) == 1)
    for first, last in gaps:
        present &= ~((counts >= first) & (counts <= last))
    code_i = (word >> 4) & 15
    code_q = word & 15
    code_i = np.where(code_i >= 8, code_i - 16, code_i)
    code_q = np.where(code_q >= 8, code_q - 16, code_q)
    level_i = 2 * code_i + 1
    level_q = 2 * code_q + 1
    result = np.zeros((len(counts), 38), dtype=np.int64)
    result[:, 0] = 1
    result[:, 1] = level_i
    result[:, 2] = level_q
    result[:, 3] = level_i * level_i
    result[:, 4] = level_q * level_q
    result[:, 5] = level_i * level_q
    rows = np.arange(len(counts))
    result[rows, 6 + code_i + 8] = 1
    result[rows, 22 + code_q + 8] = 1
    result[~present] = 0
    return result


def totals(bank):
    """The bank words (without STATS_SEQ) in the order of columns()."""
    def signed(value, bits):
        return value - (1 << bits) if value >> (bits - 1) else value
    head = [bank[2], signed(bank[4], 32), signed(bank[5], 32), bank[6], bank[7],
            signed(bank[8] | (bank[9] << 32), 64)]
    return np.array(head + list(bank[10:42]), dtype=np.int64)


def cascade_fits(words, start, log2, gaps, overflow, seen, spacing=(12, 20), margin=64):
    """Placements of the counts filled for a cascaded overflow that give the window seen exactly.

    The hold fills the FIFO and drops counts, and the core fills that gap one
    count per clk cycle when it meets the first entry written after the hold.
    It reads nothing while it fills, so once the fill outlasts about 16
    fe_clk cycles the FIFO takes its 16 entries and overflows again, and that
    second gap is filled in turn. Holds of up to about 1,400 fe_clk cycles
    therefore fill one run, or two runs with about 16 present counts between
    them (spacing), together as long as FE_GAP moved. The timing of the FIFO's
    pointer synchronizers is not specified, so the runs are found rather than
    computed. Each placement is a list of (first, last) runs.
    """
    first, last, filled = overflow[:3]
    size = 1 << log2
    counts = np.arange(first - margin, last + margin + filled, dtype=np.int64)
    values = columns(words, counts, gaps)
    values[(counts < start) | (counts >= start + size)] = 0
    wanted = totals(window(words, start, log2, gaps)) - totals(seen)
    prefix = np.vstack([np.zeros((1, 38), dtype=np.int64), np.cumsum(values, axis=0)])
    weights = np.random.default_rng(12).integers(-1000, 1000, 38)
    projected = prefix @ weights
    target = int(wanted @ weights)
    length = len(counts)
    fits = []

    def check(runs):
        sums = sum(prefix[begin + run] - prefix[begin] for begin, run in runs)
        if np.array_equal(sums, wanted):
            fits.append([(int(counts[begin]), int(counts[begin]) + run - 1) for begin, run in runs])

    run_one = projected[filled:] - projected[:length + 1 - filled]
    for begin in np.nonzero(run_one == target)[0]:
        check([(begin, filled)])
    for first_run in range(1, filled):
        second_run = filled - first_run
        sums_one = projected[first_run:] - projected[:length + 1 - first_run]
        sums_two = projected[second_run:] - projected[:length + 1 - second_run]
        for distance in range(spacing[0], spacing[1] + 1):
            starts = length - first_run - distance - second_run + 1
            if starts <= 0:
                break
            match = sums_one[:starts] + sums_two[first_run + distance:first_run + distance + starts] == target
            for begin in np.nonzero(match)[0]:
                check([(begin, first_run), (begin + first_run + distance, second_run)])
    return fits


def ceil_to(count, log2):
    size = 1 << log2
    return -(-count // size) * size


class BandState:
    """What the check knows about one band's sequence numbers."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.origins = None
        self.last_seq = None
        self.last_lost = None
        self.lost_seq = None


def check_banks(folder, banks_path):
    """Compare every bank the testbench read with the model's window. 0 when all agree."""
    bands = {}
    for band in BANDS:
        path = os.path.join(folder, f"band_{band}.hex")
        if os.path.exists(path):
            bands[band] = read_band(path)
    state = {band: BandState() for band in BANDS}
    log2 = LOG2_MIN
    # band file entry of count 0 in the current count timeline
    offset = 0
    gaps = []
    overflows = []
    cases = []
    checked = {band: 0 for band in BANDS}
    with open(banks_path) as handle:
        lines = [line.split() for line in handle if line.strip() and not line.startswith("#")]
    for number, words in enumerate(lines, 1):
        kind = words[0]
        if kind == "ctrl":
            # ctrl LOG2 ENABLE COUNT_BEFORE COUNT_AFTER
            log2, enable, before, after = (int(value) for value in words[1:5])
            for band in BANDS:
                state[band].reset()
                if enable:
                    first = ceil_to(max(before - 128, 0), log2)
                    state[band].origins = set(range(first, ceil_to(after, log2) + 1, 1 << log2))
        elif kind == "fereset":
            # fereset COUNT_AT_RESET DROPPED: the window in progress is dropped without a number
            at, dropped = int(words[1]), int(words[2])
            offset = 0
            gaps = []
            overflows = []
            for band in BANDS:
                item = state[band]
                if item.origins is None or len(item.origins) != 1:
                    item.reset()
                    continue
                origin = next(iter(item.origins))
                completed = (at >> log2 << log2) - origin >> log2
                item.origins = {ceil_to(dropped, log2) - (completed << log2)}
                item.last_lost = None
        elif kind == "core_reset":
            for band in BANDS:
                state[band].reset()
            gaps = []
            overflows = []
        elif kind == "shift":
            # shift D: capture started D edges after the band driver's count 0, so count N holds entry N + D
            offset = int(words[1])
        elif kind == "overflow":
            # overflow FIRST LAST FILLED MODE: FILLED counts from about FIRST to LAST were filled, in one
            # run (MODE exact), or in one or two runs after a hold long enough to cascade (MODE cascade)
            first, last, filled = (int(value) for value in words[1:4])
            overflows.append([first, last, filled, None, words[4] if len(words) > 4 else "exact"])
        elif kind == "lost":
            # lost BAND VALUE COUNT, read right after each bank: every window between two banks was lost
            band, lost = words[1], int(words[2])
            item = state[band]
            if item.last_lost is not None and item.last_seq is not None and item.lost_seq is not None:
                skipped = item.last_seq - item.lost_seq - 1
                if lost - item.last_lost != skipped:
                    cases.append(f"{band} window {item.last_seq}: {skipped} windows skipped since window "
                                 f"{item.lost_seq}, lost counter moved by {lost - item.last_lost}")
            item.last_lost = lost
            item.lost_seq = item.last_seq
        elif kind == "bank":
            band = words[1]
            seen = [int(value, 16) for value in words[2:]]
            if len(seen) != BANK_WORDS or band not in bands:
                cases.append(f"line {number}: cannot read the bank line")
                continue
            start = seen[1] | (seen[2] << 32)
            item = state[band]
            if item.origins is None:
                cases.append(f"{band} window at {start}: no window expected (statistics off)")
                continue
            if start % (1 << log2):
                cases.append(f"{band} window start {start} is not a multiple of 2^{log2}")
                continue
            origins = {origin for origin in item.origins if start - seen[0] * (1 << log2) == origin}
            if not origins:
                cases.append(f"{band} window at {start}: sequence number {seen[0]}, expected one of "
                             f"{sorted((start - origin) >> log2 for origin in item.origins)}")
            else:
                item.origins = origins
            if item.last_seq is not None and seen[0] <= item.last_seq:
                cases.append(f"{band} window at {start}: sequence number {seen[0]} after {item.last_seq}")
            item.last_seq = seen[0]
            end = start + (1 << log2) - 1
            touching = [gap for gap in overflows if gap[0] <= end and gap[1] >= start]
            samples = bands[band][offset:]
            if not touching:
                expected = window(samples, start, log2, gaps)
                report(cases, band, start, expected, seen)
            elif touching[0][4] == "cascade":
                gap = touching[0]
                if gap[3] is None:
                    agree = cascade_fits(samples, start, log2, gaps, gap, seen[1:])
                else:
                    agree = [runs for runs in gap[3] if window(samples, start, log2, gaps + runs) == seen[1:]]
                if not agree:
                    report(cases, band, start, window(samples, start, log2, gaps), seen,
                           f" (no placement of {gap[2]} filled counts in one run or two, {gap[0]}..{gap[1]})")
                else:
                    gap[3] = agree
                    runs = ", ".join(f"{first}..{last}" for first, last in agree[0])
                    print(f"stats-check: {band} window at {start} spans a cascaded overflow, filled counts {runs}"
                          + (f" or {len(agree) - 1} other placements" if len(agree) > 1 else ""))
            else:
                # the filled counts lie somewhere in the range; the offsets that agree are kept
                gap = touching[0]
                offsets = gap[3] if gap[3] is not None else range(gap[0], gap[1] - gap[2] + 2)
                agree = [first for first in offsets
                         if window(samples, start, log2, gaps + [(first, first + gap[2] - 1)]) == seen[1:]]
                if not agree:
                    report(cases, band, start, window(samples, start, log2, gaps + [(gap[0], gap[0] + gap[2] - 1)]),
                           seen, f" ({gap[2]} counts filled somewhere in {gap[0]}..{gap[1]})")
                else:
                    gap[3] = agree
                    print(f"stats-check: {band} window at {start} spans the overflow, filled counts "
                          f"{agree[0]}..{agree[0] + gap[2] - 1}" + (f" or {len(agree) - 1} other offsets" if len(agree) > 1 else ""))
            checked[band] += 1
        else:
            cases.append(f"line {number}: unknown line '{kind}'")
    print(f"stats-check: {checked['l1']} L1 and {checked['l5']} L5 windows, {len(cases)} differences")
    for case in cases[:30]:
        print(f"  {case}")
    return 1 if cases or checked["l1"] == 0 else 0


def report(cases, band, start, expected, seen, note=""):
    for name, mine, theirs in zip(FIELDS[1:], expected, seen[1:]):
        if mine != theirs:
            cases.append(f"{band} window at {start}: {name} {theirs:#x}, expected {mine:#x}{note}")
