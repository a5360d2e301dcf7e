"""Carrier and code NCOs of one channel, bit for bit.

Two engines integrate the same rules. ScalarChannel steps one sample at a time
exactly as the rules are written and serves as the reference for short runs.
Channel works piece by piece in closed form with NumPy and is the one used for
long runs and for the lane cases. The self-test compares them.
"""
import copy
import math
from dataclasses import dataclass, field, replace

import numpy as np

from .codes import chip_values
from .defs import DEFS

BLOCK = 1024
BAND_L1 = 0
BAND_L5 = 1

FRAC_W = 40
ONE_CHIP = 1 << FRAC_W
HALF_CHIP = 1 << (FRAC_W - 1)
MASK40 = ONE_CHIP - 1
MASK64 = (1 << 64) - 1
RATE_SHIFT = DEFS["RATE_SHIFT"]
REPLICA_ONE = DEFS["REPLICA_ONE"]

# edge weight scale: 32 times the nominal samples per chip
EDGE_SCALE = {BAND_L1: 640, BAND_L5: 128}
# half a weight step, so the weight is rounded
WEIGHT_ROUND = 1 << (FRAC_W - 1)


def wrap(value, width):
    return value & ((1 << width) - 1)


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def carrier_table():
    cos_k = [int(math.floor(31 * math.cos(2 * math.pi * (k + 0.5) / 64) + 0.5)) for k in range(64)]
    sin_k = [int(math.floor(31 * math.sin(2 * math.pi * (k + 0.5) / 64) + 0.5)) for k in range(64)]
    return np.array(cos_k, dtype=np.int64), np.array(sin_k, dtype=np.int64)


COS_TABLE, SIN_TABLE = carrier_table()


def tracking_index(count, band):
    return count >> 1 if band == BAND_L1 else count


@dataclass
class Target:
    """What a channel's target configuration and code memory hold."""

    band: int
    code: np.ndarray
    secondary: np.ndarray = None
    boc: bool = False
    k_aid: int = 0
    g_nom: int = 0

    @property
    def length(self):
        return len(self.code)

    @property
    def sec_length(self):
        return 0 if self.secondary is None else len(self.secondary)

    def sec_chip(self, index):
        """Secondary chip value (+1 or -1) and bit for a period index."""
        if self.sec_length == 0:
            return 1, 0
        bit = int(self.secondary[index % self.sec_length])
        return 1 - 2 * bit, bit


@dataclass
class NcoState:
    phase: int = 0
    freq_p: int = 0
    freq_o: int = 0
    rate_p: int = 0
    rate_o: int = 0
    jerk: int = 0
    code_seg: int = 0
    code_dll: int = 0
    period: int = 0
    chip: int = 0
    frac: int = 0
    sec_index: int = 0
    pn: int = 1

    @property
    def freq(self):
        return signed(self.freq_p + self.freq_o, 64)

    def pack(self):
        return DEFS.pack(
            "NCO",
            phase=self.phase,
            freq_p=self.freq_p,
            freq_o=self.freq_o,
            rate_p=self.rate_p,
            rate_o=self.rate_o,
            jerk=self.jerk,
            code_seg=self.code_seg,
            code_dll=self.code_dll,
            code_frac=self.frac,
            code_chip=self.chip,
            code_period=self.period,
            sec_index=self.sec_index,
            pn=self.pn,
        )

    @classmethod
    def unpack(cls, word):
        get = DEFS.unpack
        return cls(
            phase=get("NCO", word, "phase", True),
            freq_p=get("NCO", word, "freq_p", True),
            freq_o=get("NCO", word, "freq_o", True),
            rate_p=get("NCO", word, "rate_p", True),
            rate_o=get("NCO", word, "rate_o", True),
            jerk=get("NCO", word, "jerk", True),
            code_seg=get("NCO", word, "code_seg", True),
            code_dll=get("NCO", word, "code_dll", True),
            period=get("NCO", word, "code_period"),
            chip=get("NCO", word, "code_chip"),
            frac=get("NCO", word, "code_frac"),
            sec_index=get("NCO", word, "sec_index"),
            pn=get("NCO", word, "pn"),
        )


@dataclass
class Segment:
    """A prediction segment; start is a receiver count (even)."""

    start: int
    freq: int
    rate: int
    jerk: int
    code: int
    held_block: int = None

    def pack(self):
        return DEFS.pack("SEG", start=self.start, freq=self.freq, rate=self.rate,
                         jerk=self.jerk, code=self.code)


@dataclass
class Correction:
    """A loop correction table entry and when it becomes visible to the lane.

    visible_block is the first block whose context load sees the entry.
    """

    seq: int
    run: int
    block: int
    dfreq: int
    drate: int
    dcode: int
    visible_block: int

    def pack(self):
        return DEFS.pack("CORR", seq=self.seq, run=self.run, block=self.block,
                         dfreq=self.dfreq, drate=self.drate, dcode=self.dcode)


@dataclass
class Snapshot:
    channel: int
    epoch: int
    index: int
    period: int
    chip: int
    code_frac: int
    cycles: int
    carrier_frac: int
    freq: int
    code_rate: int
    flags: int = 0

    def pack(self):
        return DEFS.pack("SNAP", channel=self.channel, flags=self.flags, epoch=self.epoch,
                         period=self.period, chip=self.chip, code_frac=self.code_frac,
                         cycles=self.cycles, carrier_frac=self.carrier_frac,
                         freq=self.freq, code_rate=self.code_rate)


def code_rate(state, target):
    """Step 3 of the order of events."""
    aided = (state.freq * target.k_aid) >> 62
    return wrap(target.g_nom + aided + state.code_seg + state.code_dll, FRAC_W)


def load_segment(state, segment):
    state.freq_p = signed(segment.freq, 64)
    state.rate_p = signed(segment.rate, 64)
    state.jerk = signed(segment.jerk, 32)
    state.code_seg = signed(segment.code, 32)


def apply_correction(state, correction):
    state.freq_o = signed(state.freq_o + correction.dfreq, 64)
    state.rate_o = signed(state.rate_o + signed(correction.drate, DEFS["CORR_DRATE_W"]), 64)
    state.code_dll = signed(state.code_dll + correction.dcode, 32)


def snapshot_values(state, g_rate, target, count_band):
    """Code phase, carrier phase, Doppler and code rate reported at step 4."""
    length = target.length
    if count_band == BAND_L1:
        fine = state.chip * (ONE_CHIP << 2) + (state.frac << 2) - g_rate
        period = state.period
        if fine < 0:
            fine += length * (ONE_CHIP << 2)
            period -= 1
        chip = fine >> (FRAC_W + 2)
        code_frac = (fine & ((ONE_CHIP << 2) - 1)) >> (FRAC_W + 2 - 32)
        carrier = ((4 * state.phase - state.freq) >> 34) & MASK64
    else:
        period = state.period
        chip = state.chip
        code_frac = state.frac >> (FRAC_W - 32)
        carrier = (state.phase >> 32) & MASK64
    return dict(
        period=wrap(period, 32),
        chip=chip,
        code_frac=code_frac,
        cycles=carrier >> 32,
        carrier_frac=carrier & 0xFFFFFFFF,
        freq=wrap(state.freq >> 32, 32),
        code_rate=g_rate >> 8,
    )


def lfsr_bits(seed, count):
    """Noise-tap bits s[22] of the 23-bit LFSR for count samples from seed."""
    seed = wrap(seed, 23) or 1
    stream = np.zeros(count + 23, dtype=np.uint8)
    for bit in range(23):
        stream[22 - bit] = (seed >> bit) & 1
    position = 23
    while position < count + 23:
        chunk = min(18, count + 23 - position)
        stream[position:position + chunk] = (stream[position - 23:position - 23 + chunk]
                                             ^ stream[position - 18:position - 18 + chunk])
        position += chunk
    return stream[:count]


def lfsr_state_after(seed, count):
    seed = wrap(seed, 23) or 1
    bits = lfsr_bits(seed, count + 23)
    # state after count steps holds stream bits count..count+22, with bit 22 oldest
    state = 0
    for bit in range(23):
        state |= int(bits[count + 22 - bit]) << bit
    return state


@dataclass
class Schedule:
    """Everything that changes a channel's NCOs after its START."""

    start_block: int
    state: NcoState
    segments: list = field(default_factory=list)
    corrections: list = field(default_factory=list)
    run: int = 0


def resolve_segments(schedule, band):
    """Effective switch sample of every segment, with its late flag."""
    first = BLOCK * schedule.start_block
    resolved = []
    for segment in sorted(schedule.segments, key=lambda item: item.start):
        sample = tracking_index(segment.start, band)
        held = schedule.start_block if segment.held_block is None else segment.held_block
        late = sample < BLOCK * held
        if late:
            sample = BLOCK * held
        if sample < first:
            continue
        resolved.append((sample, segment, late))
    return resolved


def signed32(value):
    return signed(wrap(value, 32), 32)


def correction_block(correction, earliest):
    """First block a >= earliest of the parity of the correction's due block, or None.

    The table holds one entry per channel for each parity of the due block, and
    the lookup of block a reads the entry of a's parity.
    """
    first = max(correction.block, correction.visible_block, earliest)
    if (first - correction.block) & 1:
        first += 1
    return first


def resolve_corrections(schedule):
    """Block at which each correction applies, with its late flag.

    Corrections are in the order they are written. An entry of another run is
    never applied. An entry is applied at the first lookup of its parity that
    sees it at or after its block, unless a later entry of that parity has
    replaced it by then. Nothing is applied at the START block.

    The lane knows an entry it has applied by its SEQ and due block together.
    SEQ counts the entries of both parities, so after 255 entries of one parity
    the next of the other can carry the SEQ last applied from its own.
    """
    applied = {}
    entries = schedule.corrections
    last_applied = {}
    candidates = []
    for number, correction in enumerate(entries):
        block = correction_block(correction, schedule.start_block + 1)
        candidates.append((block, number))
    for block, number in sorted(candidates):
        parity = block & 1
        # the table entry of this parity at the lookup of block
        held = None
        for other in entries:
            if other.block & 1 == parity and other.visible_block <= block:
                held = other
        correction = entries[number]
        if held is not correction or correction.run != schedule.run:
            continue
        identity = (wrap(correction.seq, 8), wrap(correction.block, 32))
        if signed32(correction.block - block) > 0 or last_applied.get(parity) == identity:
            continue
        last_applied[parity] = identity
        applied[block] = (correction, block > correction.block)
    return applied


class ScalarChannel:
    """Literal sample-by-sample integration, for short reference runs."""

    def __init__(self, target, schedule):
        self.target = target
        self.schedule = schedule

    def run(self, stop):
        """Step from the START sample to stop (exclusive).

        Returns per-sample carrier index, replica, noise bit and epoch flag,
        and the step-4 state and code rate of every sample.
        """
        target = self.target
        band = target.band
        start = BLOCK * self.schedule.start_block
        segments = resolve_segments(self.schedule, band)
        corrections = resolve_corrections(self.schedule)
        values = chip_values(target.code)
        length = target.length
        state = copy.deepcopy(self.schedule.state)
        state.pn = wrap(state.pn, 23) or 1
        count = stop - start
        carrier = np.zeros(count, dtype=np.int64)
        replica = np.zeros(count, dtype=np.int64)
        noise = np.zeros(count, dtype=np.int64)
        epoch = np.zeros(count, dtype=bool)
        states = []
        g_rate = 0
        segment_position = 0
        block_entry = {}
        for offset in range(count):
            sample = start + offset
            event = False
            if sample % BLOCK == 0:
                block_entry[offset] = copy.copy(state)
                event = True
                if sample != start:
                    state.rate_p = signed(state.rate_p + state.jerk, 64)
                    entry = corrections.get(sample // BLOCK)
                    if entry:
                        apply_correction(state, entry[0])
            if segment_position < len(segments) and segments[segment_position][0] == sample:
                load_segment(state, segments[segment_position][1])
                segment_position += 1
                event = True
            if event:
                g_rate = code_rate(state, target)

            # sample use
            carrier[offset] = (state.phase >> 58) & 63
            head = state.chip * ONE_CHIP + state.frac + (g_rate >> 1)
            index = head >> FRAC_W
            if index >= length:
                index -= length
            fraction = head & MASK40
            if target.boc:
                if fraction >= HALF_CHIP:
                    past = fraction - HALF_CHIP
                    before, after = values[index], -values[index]
                else:
                    past = fraction
                    before, after = -values[(index - 1) % length], values[index]
            else:
                past = fraction
                before, after = values[(index - 1) % length], values[index]
            if past < g_rate and before != after:
                weight = min(REPLICA_ONE, (past * EDGE_SCALE[band] + WEIGHT_ROUND) >> FRAC_W)
                replica[offset] = before * (REPLICA_ONE - weight) + after * weight
            else:
                replica[offset] = REPLICA_ONE * after
            noise[offset] = (state.pn >> 22) & 1
            states.append((copy.copy(state), g_rate))

            # step
            state.phase = signed(state.phase + state.freq, 96)
            state.freq_p = signed(state.freq_p + (state.rate_p >> RATE_SHIFT), 64)
            state.freq_o = signed(state.freq_o + (state.rate_o >> RATE_SHIFT), 64)
            position = state.chip * ONE_CHIP + state.frac + g_rate
            if position >= length * ONE_CHIP:
                position -= length * ONE_CHIP
                state.period = wrap(state.period + 1, 32)
                state.sec_index = (state.sec_index + 1) % max(target.sec_length, 1)
                if offset + 1 < count:
                    epoch[offset + 1] = True
            state.chip = position >> FRAC_W
            state.frac = position & MASK40
            new_bit = ((state.pn >> 22) ^ (state.pn >> 17)) & 1
            state.pn = wrap((state.pn << 1) | new_bit, 23)
        return dict(start=start, carrier=carrier, replica=replica, noise=noise, epoch=epoch,
                    states=states, final=state, block_entry=block_entry)


@dataclass
class Piece:
    """Samples first to last (exclusive) with constant F step, rate and G."""

    first: int
    last: int
    state: NcoState
    g_rate: int


class Channel:
    """Closed-form integration of one channel over a run."""

    def __init__(self, target, schedule):
        self.target = target
        self.schedule = schedule
        self.pieces = []
        self.block_states = {}
        self.start = BLOCK * schedule.start_block

    def _advance(self, state, steps, g_rate):
        """Closed form over steps samples; returns the number of code epochs."""
        rate_p = state.rate_p >> RATE_SHIFT
        rate_o = state.rate_o >> RATE_SHIFT
        freq = state.freq
        state.phase = signed(state.phase + steps * freq + steps * (steps - 1) // 2 * (rate_p + rate_o), 96)
        state.freq_p = signed(state.freq_p + steps * rate_p, 64)
        state.freq_o = signed(state.freq_o + steps * rate_o, 64)
        span = self.target.length * ONE_CHIP
        position = state.chip * ONE_CHIP + state.frac + steps * g_rate
        wraps = position // span
        position -= wraps * span
        state.period = wrap(state.period + wraps, 32)
        if self.target.sec_length:
            state.sec_index = (state.sec_index + wraps) % self.target.sec_length
        state.chip = position >> FRAC_W
        state.frac = position & MASK40
        return wraps

    def begin(self):
        """Start at the START block; blocks are then added by extend()."""
        schedule = self.schedule
        self.segments = resolve_segments(schedule, self.target.band)
        self.corrections = resolve_corrections(schedule)
        self.late_corrections = {block for block, (_, late) in self.corrections.items() if late}
        self.late_segments = {sample for sample, _, late in self.segments if late}
        self.state = copy.deepcopy(schedule.state)
        self.state.pn = wrap(self.state.pn, 23) or 1
        self.pieces = []
        self.block_states = {}
        self.next_block = schedule.start_block
        self.segment_position = 0
        self.start = BLOCK * schedule.start_block
        self.stop = self.start

    def add_correction(self, correction):
        """A correction the loop writes while the channel runs.

        It applies at the first block of its parity not yet extended, at or
        after its due block and its visible block (the next block when that is
        not given), and replaces a correction of the same parity that is still
        waiting.
        """
        visible = correction.visible_block
        if visible is None:
            visible = self.next_block
        block = correction_block(replace(correction, visible_block=visible), self.next_block)
        for waiting in [key for key in self.corrections if key >= max(visible, self.next_block) and (key - block) % 2 == 0]:
            del self.corrections[waiting]
            self.late_corrections.discard(waiting)
        if correction.run != self.schedule.run:
            return
        late = block > correction.block
        self.corrections[block] = (correction, late)
        if late:
            self.late_corrections.add(block)

    def extend(self):
        """Add the pieces of the next block."""
        target = self.target
        state = self.state
        block = self.next_block
        first = BLOCK * block
        if block != self.schedule.start_block:
            state.pn = lfsr_state_after(state.pn, BLOCK)
        self.block_states[block] = copy.deepcopy(state)
        if block != self.schedule.start_block:
            state.rate_p = signed(state.rate_p + state.jerk, 64)
            entry = self.corrections.get(block)
            if entry:
                apply_correction(state, entry[0])

        # pieces of this block, cut at segment switches
        switches = {}
        segments = self.segments
        while self.segment_position < len(segments) and segments[self.segment_position][0] < first + BLOCK:
            switches[segments[self.segment_position][0]] = segments[self.segment_position][1]
            self.segment_position += 1
        cuts = sorted(set([first, first + BLOCK]) | set(switches))
        for index in range(len(cuts) - 1):
            if cuts[index] in switches:
                load_segment(state, switches[cuts[index]])
            g_rate = code_rate(state, target)
            self.pieces.append(Piece(cuts[index], cuts[index + 1], copy.deepcopy(state), g_rate))
            self._advance(state, cuts[index + 1] - cuts[index], g_rate)
        self.next_block = block + 1
        self.stop = BLOCK * self.next_block

    def forget(self, before):
        """Drop pieces that end before a sample, to keep long runs small."""
        keep = 0
        while keep < len(self.pieces) - 1 and self.pieces[keep].last <= before:
            keep += 1
        del self.pieces[:keep]

    def integrate(self, stop):
        """Build the pieces from the START sample up to stop (exclusive)."""
        self.begin()
        while self.stop < stop:
            self.extend()
        final = copy.deepcopy(self.state)
        final.pn = lfsr_state_after(final.pn, BLOCK)
        self.block_states[self.next_block] = final
        self.final = final

    def state_at(self, sample):
        """Step-4 state and code rate at a sample of the run."""
        low, high = 0, len(self.pieces)
        while high - low > 1:
            middle = (low + high) // 2
            if self.pieces[middle].first <= sample:
                low = middle
            else:
                high = middle
        piece = self.pieces[low]
        state = copy.deepcopy(piece.state)
        self._advance(state, sample - piece.first, piece.g_rate)
        return state, piece.g_rate

    def streams(self, first, last):
        """Carrier index, replica, noise bit and epoch flag for samples first..last-1.

        Samples before the START sample give replica 0 and no epoch.
        """
        target = self.target
        count = last - first
        carrier = np.zeros(count, dtype=np.int64)
        replica = np.zeros(count, dtype=np.int64)
        epoch = np.zeros(count, dtype=bool)
        values = chip_values(target.code)
        length = target.length
        span = length * ONE_CHIP
        for piece in self.pieces:
            lo = max(piece.first, first)
            hi = min(piece.last, last)
            if lo >= hi:
                continue
            state = piece.state
            offset_lo = lo - piece.first
            offset_from = max(offset_lo - 1, 0)
            steps = np.arange(offset_from, hi - piece.first + 1, dtype=np.int64)
            inside = slice(offset_lo - offset_from, offset_lo - offset_from + hi - lo)

            # carrier table index from the low 64 bits of P
            rate = (state.rate_p >> RATE_SHIFT) + (state.rate_o >> RATE_SHIFT)
            half = (steps * (steps - 1) // 2).astype(np.uint64)
            low_bits = (np.uint64(state.phase & MASK64)
                        + steps.astype(np.uint64) * np.uint64(state.freq & MASK64)
                        + half * np.uint64(rate & MASK64))
            carrier[lo - first:hi - first] = (low_bits[inside] >> np.uint64(58)).astype(np.int64)

            # code position and epochs (the sample after a wrapping step)
            position = state.chip * ONE_CHIP + state.frac + steps * piece.g_rate
            wraps = position // span
            position = position - wraps * span
            epoch_samples = piece.first + steps[1:]
            wrapped = np.diff(wraps) > 0
            keep = wrapped & (epoch_samples >= first) & (epoch_samples < last)
            epoch[epoch_samples[keep] - first] = True

            # edge-weighted replica
            head = position[inside] + (piece.g_rate >> 1)
            index = head >> FRAC_W
            index = np.where(index >= length, index - length, index)
            fraction = head & MASK40
            if target.boc:
                second = fraction >= HALF_CHIP
                past = np.where(second, fraction - HALF_CHIP, fraction)
                before = np.where(second, values[index], -values[(index - 1) % length])
                after = np.where(second, -values[index], values[index])
            else:
                past = fraction
                before = values[(index - 1) % length]
                after = values[index]
            edge = (past < piece.g_rate) & (before != after)
            weight = np.minimum(REPLICA_ONE, (past * EDGE_SCALE[target.band] + WEIGHT_ROUND) >> FRAC_W)
            replica[lo - first:hi - first] = np.where(
                edge, before * (REPLICA_ONE - weight) + after * weight, REPLICA_ONE * after)

        noise = np.zeros(count, dtype=np.int64)
        lo = max(first, self.start)
        if lo < last:
            block_first = BLOCK * (lo // BLOCK)
            bits = lfsr_bits(self.block_states[lo // BLOCK].pn, last - block_first)
            noise[lo - first:] = bits[lo - block_first:]
        epoch[: max(0, min(self.start, last) - first)] = False
        return carrier, replica, noise, epoch

    def code_positions(self, samples):
        """Period count, chip index, fraction and secondary index at given samples (sorted)."""
        samples = np.asarray(samples, dtype=np.int64)
        span = self.target.length * ONE_CHIP
        period = np.zeros(len(samples), dtype=np.int64)
        chip = np.zeros(len(samples), dtype=np.int64)
        frac = np.zeros(len(samples), dtype=np.int64)
        sec_index = np.zeros(len(samples), dtype=np.int64)
        for piece in self.pieces:
            inside = (samples >= piece.first) & (samples < piece.last)
            if not inside.any():
                continue
            state = piece.state
            position = state.chip * ONE_CHIP + state.frac + (samples[inside] - piece.first) * piece.g_rate
            wraps = position // span
            position = position - wraps * span
            period[inside] = (state.period + wraps) & 0xFFFFFFFF
            chip[inside] = position >> FRAC_W
            frac[inside] = position & MASK40
            sec_index[inside] = (state.sec_index + wraps) % max(self.target.sec_length, 1)
        return period, chip, frac, sec_index

    def snapshot(self, channel, epoch_number, count, flags=0):
        sample = tracking_index(count, self.target.band)
        state, g_rate = self.state_at(sample)
        fields = snapshot_values(state, g_rate, self.target, self.target.band)
        return Snapshot(channel=channel, epoch=wrap(epoch_number, 32), index=sample, flags=flags,
                        **fields)
