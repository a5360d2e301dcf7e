"""Correlator lane: wipe-off, taps, dumps and snapshots of one channel."""
from dataclasses import dataclass

import numpy as np

from .defs import DEFS
from .nco import BLOCK, COS_TABLE, REPLICA_ONE, SIN_TABLE, tracking_index, wrap

ACC_W = DEFS["ACC_W"]
NUM_TAPS = DEFS["NUM_TAPS"]
TAP_NAMES = ("very_early", "early", "prompt", "late", "very_late", "noise")


def wrap_signed(values, width):
    values = np.asarray(values, dtype=np.int64) & ((1 << width) - 1)
    return np.where(values >> (width - 1) != 0, values - (1 << width), values)


@dataclass
class Dump:
    channel: int
    run: int
    period: int
    index: int
    sums: list
    flags: int
    freq_o: int = 0
    rate_o: int = 0
    code_dll: int = 0

    @property
    def block(self):
        return self.index >> 10

    def pack(self):
        """Tap t holds I in bits 72t+35:72t and Q in bits 72t+71:72t+36.

        The offset part is the step-4 state at the epoch sample.
        """
        accumulators = 0
        for tap, (in_phase, quadrature) in enumerate(self.sums):
            accumulators |= wrap(int(in_phase), ACC_W) << (2 * ACC_W * tap)
            accumulators |= wrap(int(quadrature), ACC_W) << (2 * ACC_W * tap + ACC_W)
        return DEFS.pack("DUMP", acc=accumulators, channel=self.channel, run=self.run,
                         period=self.period, epoch_index=self.index, block=self.block,
                         flags=self.flags, freq_o=self.freq_o, rate_o=self.rate_o,
                         code_dll=self.code_dll)


def flag(name):
    return 1 << DEFS["DFLAG_" + name]


def correlate(channel, samples_i, samples_q, first, spacing, channel_id, run,
              invalid_blocks=(), last=None):
    """Dumps of a channel over tracking samples first..last-1.

    samples_i and samples_q hold the tracking stream from sample first on. The
    channel must have been integrated past last plus the very-early spacing.
    """
    near, far = spacing
    if last is None:
        last = first + len(samples_i)
    start = channel.start
    lo = max(first, start)
    if lo >= last:
        return []
    carrier, replica, noise, epoch = channel.streams(lo - far, last + far)
    inner = slice(far, far + last - lo)
    index = carrier[inner]
    samples_i = np.asarray(samples_i[lo - first:last - first], dtype=np.int64)
    samples_q = np.asarray(samples_q[lo - first:last - first], dtype=np.int64)
    wiped_i = samples_i * COS_TABLE[index] + samples_q * SIN_TABLE[index]
    wiped_q = samples_q * COS_TABLE[index] - samples_i * SIN_TABLE[index]

    count = last - lo
    taps = [
        replica[far + far:far + far + count],
        replica[far + near:far + near + count],
        replica[far:far + count],
        replica[far - near:far - near + count],
        replica[0:count],
        REPLICA_ONE * (1 - 2 * noise[inner]),
    ]

    epochs = np.nonzero(epoch[inner])[0] + lo
    epochs = epochs[epochs > start]
    if len(epochs) == 0:
        return []
    bounds = np.concatenate(([lo], epochs)) - lo
    invalid = set(invalid_blocks)
    late_blocks = {block * BLOCK for block in getattr(channel, "late_corrections", ())}
    late_segments = set(getattr(channel, "late_segments", ()))
    band = channel.target.band
    sums = []
    end = bounds[-1]
    for tap in taps:
        in_phase = np.add.reduceat((wiped_i * tap)[:end], bounds[:-1])
        quadrature = np.add.reduceat((wiped_q * tap)[:end], bounds[:-1])
        sums.append((in_phase, quadrature))

    dumps = []
    for number, epoch_sample in enumerate(epochs):
        opened = lo if number == 0 else int(epochs[number - 1])
        state, _ = channel.state_at(int(epoch_sample) - 1)
        sign, sec_bit = channel.target.sec_chip(state.sec_index)
        flags = 0
        if number == 0 and opened == start:
            flags |= flag("PARTIAL")
        blocks = range(opened >> 10, (int(epoch_sample) - 1 >> 10) + 1)
        if any(block in invalid for block in blocks):
            flags |= flag("INVALID")
        if any(opened <= sample < epoch_sample for sample in late_blocks):
            flags |= flag("LATE_CORR")
        if any(opened <= sample < epoch_sample for sample in late_segments):
            flags |= flag("SEG_LATE")
        if sec_bit:
            flags |= flag("SEC_CHIP")
        if band:
            flags |= flag("BAND")
        tap_sums = []
        for tap in range(NUM_TAPS):
            in_phase = sign * sums[tap][0][number]
            quadrature = sign * sums[tap][1][number]
            tap_sums.append((int(wrap_signed(in_phase, ACC_W)), int(wrap_signed(quadrature, ACC_W))))
        offset, _ = channel.state_at(int(epoch_sample))
        dumps.append(Dump(channel=channel_id, run=run, period=state.period, index=int(epoch_sample),
                          sums=tap_sums, flags=flags, freq_o=offset.freq_o, rate_o=offset.rate_o,
                          code_dll=offset.code_dll))
    return dumps


def snapshots(channel, epochs, channel_id, invalid_blocks=(), last=None):
    """Snapshots at measurement epochs given as (number, receiver count)."""
    band = channel.target.band
    invalid = set(invalid_blocks)
    late_blocks = set(getattr(channel, "late_corrections", ()))
    late_segment_blocks = {sample >> 10 for sample in getattr(channel, "late_segments", ())}
    result = []
    for number, count in epochs:
        sample = tracking_index(count, band)
        if sample < channel.start or (last is not None and sample >= last):
            continue
        block = sample >> 10
        flags = 1 << DEFS["SFLAG_VALID"]
        if block in invalid:
            flags |= 1 << DEFS["SFLAG_INVALID_BLOCK"]
        if block in late_segment_blocks:
            flags |= 1 << DEFS["SFLAG_SEG_LATE"]
        if block in late_blocks:
            flags |= 1 << DEFS["SFLAG_LATE_CORR"]
        result.append(channel.snapshot(channel_id, number, count, flags))
    return result


def scalar_correlate(target, reference, samples_i, samples_q, first, spacing, last):
    """Per-sample accumulation for cross-checking, from a ScalarChannel run."""
    near, far = spacing
    start = reference["start"]
    replica = reference["replica"]

    def replica_at(sample):
        offset = sample - start
        if offset < 0 or offset >= len(replica):
            return 0
        return int(replica[offset])

    totals = [[0, 0] for _ in range(NUM_TAPS)]
    result = []
    for sample in range(max(first, start), last):
        offset = sample - start
        if reference["epoch"][offset]:
            state, _ = reference["states"][offset - 1]
            sign, _ = target.sec_chip(state.sec_index)
            result.append((sample, state.period,
                           [(int(wrap_signed(sign * a, ACC_W)), int(wrap_signed(sign * b, ACC_W)))
                            for a, b in totals]))
            totals = [[0, 0] for _ in range(NUM_TAPS)]
        k = int(reference["carrier"][offset])
        i_value = int(samples_i[sample - first])
        q_value = int(samples_q[sample - first])
        wiped_i = i_value * int(COS_TABLE[k]) + q_value * int(SIN_TABLE[k])
        wiped_q = q_value * int(COS_TABLE[k]) - i_value * int(SIN_TABLE[k])
        taps = [replica_at(sample + far), replica_at(sample + near), replica_at(sample),
                replica_at(sample - near), replica_at(sample - far),
                REPLICA_ONE * (1 - 2 * int(reference["noise"][offset]))]
        for tap, value in enumerate(taps):
            totals[tap][0] += wiped_i * value
            totals[tap][1] += wiped_q * value
    return result
