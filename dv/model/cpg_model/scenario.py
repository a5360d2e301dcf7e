"""Seeded scenarios: satellites, band samples, predictions, assistance and truth."""
import json
from dataclasses import asdict, dataclass, field

import numpy as np

from . import codes
from .nco import BAND_L1, BAND_L5, BLOCK, ONE_CHIP, Schedule, wrap
from .signal import (NOISE_SIGMA, TRACK_RATE, Satellite, aiding_ratio, amplitude, nominal_code_rate, quantize,
                     truth_state)

CHUNK = 1 << 20
DATA_BITS = 4096


def bit_periods(band):
    return 20 if band == BAND_L1 else 10


@dataclass
class SatelliteSpec:
    """What a scenario file says about one signal."""

    channel: int
    band: int
    prn: int = 0
    code_length: int = 1023
    boc: bool = False
    secondary_length: int = 0
    doppler: float = 0.0
    rate: float = 0.0
    jerk: float = 0.0
    code_phase: float = 0.0
    carrier_phase: float = 0.0
    cn0: float = 40.0
    data: bool = True
    code_seed: int = 0
    # assistance from ring 64 + channel, symbol q carrying data bit q + assist_shift
    assist: bool = False
    assist_shift: int = 0
    # KAID and G_nom of the channel's target in place of the band's reset
    # values. With its own G_nom the code runs at exactly that rate.
    k_aid: int = None
    g_nom: int = None

    def satellite(self):
        rng = np.random.default_rng(self.code_seed)
        if self.prn:
            code = codes.ca_code(self.prn)
        else:
            code = codes.random_code(self.code_length, rng)
        secondary = codes.random_code(self.secondary_length, rng) if self.secondary_length else None
        data = codes.random_code(DATA_BITS, rng) if self.data else None
        chip_rate = 0.0 if self.g_nom is None else self.g_nom * TRACK_RATE[self.band] / 2 ** 40
        periods_per_bit = bit_periods(self.band)
        return Satellite(band=self.band, code=code, origin=0, code_phase=self.code_phase,
                         carrier_phase=self.carrier_phase, doppler=self.doppler, rate=self.rate,
                         jerk=self.jerk, secondary=secondary, boc=self.boc, data=data,
                         periods_per_bit=periods_per_bit, cn0=self.cn0, channel=self.channel,
                         prn=self.prn, chip_rate=chip_rate)


@dataclass
class ScenarioSpec:
    name: str
    build: str
    seed: int
    counts: int
    satellites: list = field(default_factory=list)
    missing: list = field(default_factory=list)
    epoch_start: int = 40920
    epoch_period: int = 40920
    segments: list = field(default_factory=list)
    pll_bw: float = 15.0
    dll_bw: float = 1.0
    window: float = 0.0
    # channels start this many chips ahead of the truth
    code_offset: float = 0.0
    # epochs left out of the code bias, None for the first 20 of a run over 40
    settle_epochs: int = None
    # integration length in code periods, and loop registers changed from reset
    int_len: int = 1
    loop_globals: dict = field(default_factory=dict)
    # segments at absolute receiver counts: [count, frequency error in Hz]
    segment_counts: list = field(default_factory=list)
    # checks of the corner a scenario is built for (see topcorner)
    corner: dict = field(default_factory=dict)

    @property
    def l5(self):
        return self.build == "l1l5"

    def save(self, path):
        with open(path, "w") as handle:
            json.dump(asdict(self), handle, indent=1)

    @classmethod
    def load(cls, path):
        with open(path) as handle:
            data = json.load(handle)
        data["satellites"] = [SatelliteSpec(**item) for item in data["satellites"]]
        return cls(**data)


def shift_code(state, target, chips):
    """Move the code phase of a state by chips, carrying into the chip index and period."""
    span = target.length * ONE_CHIP
    position = state.chip * ONE_CHIP + state.frac + int(round(chips * ONE_CHIP))
    periods, position = divmod(position, span)
    state.period = wrap(state.period + periods, 32)
    state.sec_index = (state.sec_index + periods) % max(1, target.sec_length)
    state.chip, state.frac = position // ONE_CHIP, position % ONE_CHIP


class Scenario:
    def __init__(self, spec):
        self.spec = spec
        self.satellites = [item.satellite() for item in spec.satellites]
        self._band = {}

    def bands(self):
        return (BAND_L1, BAND_L5) if self.spec.l5 else (BAND_L1,)

    def valid(self, band, first, count):
        mask = np.ones(count, dtype=bool)
        for drop_band, drop_first, drop_count in self.spec.missing:
            if drop_band != band:
                continue
            lo = max(drop_first, first)
            hi = min(drop_first + drop_count, first + count)
            if lo < hi:
                mask[lo - first:hi - first] = False
        return mask

    def band_codes(self, band):
        """4-bit I and Q codes of every count of the run, generated once."""
        if band in self._band:
            return self._band[band]
        spec = self.spec
        rng = np.random.default_rng([spec.seed, band])
        codes_i = np.empty(spec.counts, dtype=np.int8)
        codes_q = np.empty(spec.counts, dtype=np.int8)
        members = [sat for sat in self.satellites if sat.band == band]
        for first in range(0, spec.counts, CHUNK):
            count = min(CHUNK, spec.counts - first)
            counts = first + np.arange(count, dtype=np.int64)
            total = rng.normal(0.0, NOISE_SIGMA, count) + 1j * rng.normal(0.0, NOISE_SIGMA, count)
            for sat in members:
                signal = sat.windowed_baseband(counts, spec.window) if spec.window else sat.baseband(counts)
                total += amplitude(sat.cn0) * signal
            codes_i[first:first + count] = quantize(total.real)
            codes_q[first:first + count] = quantize(total.imag)
        self._band[band] = (codes_i, codes_q)
        return codes_i, codes_q

    def write_band_file(self, band, path):
        """One line per count: valid in bit 8, I code in bits 7:4, Q code in bits 3:0."""
        codes_i, codes_q = self.band_codes(band)
        valid = self.valid(band, 0, self.spec.counts)
        words = (valid.astype(np.int64) << 8) | ((codes_i.astype(np.int64) & 15) << 4) | (codes_q.astype(np.int64) & 15)
        with open(path, "w") as handle:
            for first in range(0, len(words), CHUNK):
                handle.write("\n".join(format(int(word), "03x") for word in words[first:first + CHUNK]))
                handle.write("\n")

    def tracking_block(self, band, block):
        """Tracking I and Q of one block, as the front end forms them."""
        codes_i, codes_q = self.band_codes(band)
        scale = 2 if band == BAND_L1 else 1
        first = scale * BLOCK * block
        count = scale * BLOCK
        levels_i = np.zeros(count, dtype=np.int64)
        levels_q = np.zeros(count, dtype=np.int64)
        hi = min(first + count, self.spec.counts)
        if hi > first:
            valid = self.valid(band, first, hi - first)
            levels_i[:hi - first] = np.where(valid, 2 * codes_i[first:hi].astype(np.int64) + 1, 0)
            levels_q[:hi - first] = np.where(valid, 2 * codes_q[first:hi].astype(np.int64) + 1, 0)
        if band == BAND_L1:
            pair_ok = np.ones(BLOCK, dtype=bool)
            if hi > first:
                valid = np.concatenate((self.valid(band, first, hi - first), np.zeros(count - (hi - first), dtype=bool)))
                pair_ok = valid[0::2] & valid[1::2]
            else:
                pair_ok[:] = False
            sum_i = np.where(pair_ok, levels_i[0::2] + levels_i[1::2], 0)
            sum_q = np.where(pair_ok, levels_q[0::2] + levels_q[1::2], 0)
            return sum_i, sum_q
        return levels_i, levels_q

    def block_valid(self, band, block):
        scale = 2 if band == BAND_L1 else 1
        first = scale * BLOCK * block
        return bool(self.valid(band, first, scale * BLOCK).all()) and first + scale * BLOCK <= self.spec.counts

    def target(self, index):
        from .nco import Target

        sat = self.satellites[index]
        item = self.spec.satellites[index]
        return Target(band=sat.band, code=sat.code, secondary=sat.secondary, boc=sat.boc,
                      k_aid=aiding_ratio(sat.band) if item.k_aid is None else item.k_aid,
                      g_nom=nominal_code_rate(sat.band) if item.g_nom is None else item.g_nom)

    def start_schedule(self, index, start_block, run, seed_pn):
        target = self.target(index)
        state = truth_state(self.satellites[index], BLOCK * start_block, target.k_aid, target.g_nom)
        state.pn = seed_pn
        if self.spec.code_offset:
            shift_code(state, target, self.spec.code_offset)
        return target, Schedule(start_block=start_block, state=state, run=run)

    def epochs(self, band, first_block, last_block):
        """Measurement epochs by block: (number, tracking index)."""
        spec = self.spec
        by_block = {}
        number = 0
        count = spec.epoch_start
        while True:
            sample = count >> 1 if band == BAND_L1 else count
            if sample >= BLOCK * last_block:
                break
            if sample >= BLOCK * first_block:
                by_block.setdefault(sample >> 10, []).append((number, sample))
            number += 1
            count += spec.epoch_period
        return by_block

    def segments(self, index, start_block):
        """Prediction segments of a signal, each taken from the truth at its switch.

        The scenario gives them as (blocks after the START, offset in the block,
        frequency error in Hz), or as (receiver count, frequency error in Hz).
        """
        from .nco import Segment

        target = self.target(index)
        satellite = self.satellites[index]
        scale = 2 if satellite.band == BAND_L1 else 1
        rate = 20.46e6 if satellite.band == BAND_L1 else 40.92e6
        switches = [(BLOCK * (start_block + blocks) + offset, error_hz)
                    for blocks, offset, error_hz in self.spec.segments]
        switches += [(count // scale, error_hz) for count, error_hz in self.spec.segment_counts]
        result = []
        for sample, error_hz in sorted(switches):
            state = truth_state(satellite, sample, target.k_aid, target.g_nom)
            error = int(round(error_hz / rate * 2 ** 64))
            result.append(Segment(start=scale * sample, freq=state.freq_p + error, rate=state.rate_p,
                                  jerk=state.jerk, code=state.code_seg))
        return result

    def assist_symbols(self, index, count):
        """The first count symbols of a signal's assistance stream, 1 for a sign of -1."""
        item = self.spec.satellites[index]
        data = self.satellites[index].data
        return [int(data[(symbol + item.assist_shift) % len(data)]) for symbol in range(count)]

    def assist_words(self, index, words):
        """Assistance ring entries: 128 symbols a word, symbol i of a word in bit i."""
        symbols = self.assist_symbols(index, 128 * words)
        return [sum(bit << number for number, bit in enumerate(symbols[128 * word:128 * word + 128]))
                for word in range(words)]

    def truth_code(self, index, count):
        """Truth code phase in chips at a receiver count, as period count and chips."""
        sat = self.satellites[index]
        chips = sat.chips(float(count))
        return chips
