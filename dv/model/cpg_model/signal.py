"""Satellite truth and 4-bit band samples."""
from dataclasses import dataclass

import numpy as np

from .codes import chip_values
from .nco import BAND_L1, BAND_L5, BLOCK, NcoState, signed, wrap

SAMPLE_RATE = 40.92e6
CHIP_RATE = {BAND_L1: 1.023e6, BAND_L5: 10.23e6}
CARRIER_RATIO = {BAND_L1: 1540, BAND_L5: 115}
TRACK_RATE = {BAND_L1: SAMPLE_RATE / 2, BAND_L5: SAMPLE_RATE}


def nominal_code_rate(band):
    return round(CHIP_RATE[band] / TRACK_RATE[band] * 2 ** 40)


def aiding_ratio(band):
    return round(2 ** 38 / CARRIER_RATIO[band])


@dataclass
class Satellite:
    """Truth of one signal, referred to receiver count origin.

    Doppler f(t) = doppler + rate t + jerk t^2 / 2 in Hz with t = (N - origin) / fs.
    The code phase carries the carrier Doppler scaled by the band's ratio.
    """

    band: int
    code: np.ndarray
    origin: int = 0
    code_phase: float = 0.0
    carrier_phase: float = 0.0
    doppler: float = 0.0
    rate: float = 0.0
    jerk: float = 0.0
    secondary: np.ndarray = None
    boc: bool = False
    data: np.ndarray = None
    periods_per_bit: int = 20
    cn0: float = 45.0
    channel: int = 0
    prn: int = 0
    # chips per second without Doppler, 0 for the band's chip rate
    chip_rate: float = 0.0

    @property
    def length(self):
        return len(self.code)

    @property
    def code_rate(self):
        return self.chip_rate or CHIP_RATE[self.band]

    def seconds(self, count):
        return (np.asarray(count, dtype=np.float64) - self.origin) / SAMPLE_RATE

    def carrier_cycles(self, count):
        """Carrier phase in cycles relative to carrier_phase."""
        t = self.seconds(count)
        return self.doppler * t + self.rate * t ** 2 / 2 + self.jerk * t ** 3 / 6

    def frequency(self, count):
        t = self.seconds(count)
        return self.doppler + self.rate * t + self.jerk * t ** 2 / 2

    def chips(self, count):
        """Unwrapped code phase in chips."""
        t = self.seconds(count)
        return (self.code_phase + self.code_rate * t
                + self.carrier_cycles(count) / CARRIER_RATIO[self.band])

    def baseband(self, counts):
        """Unit-amplitude complex signal at band samples."""
        chips = self.chips(counts)
        whole = np.floor(chips).astype(np.int64)
        period = whole // self.length
        index = whole - period * self.length
        value = chip_values(self.code)[index].astype(np.float64)
        if self.boc:
            value *= np.where(chips - whole < 0.5, 1.0, -1.0)
        if self.secondary is not None and len(self.secondary):
            value *= chip_values(self.secondary)[period % len(self.secondary)]
        if self.data is not None and len(self.data):
            value *= chip_values(self.data)[(period // self.periods_per_bit) % len(self.data)]
        phase = 2 * np.pi * (self.carrier_phase + self.carrier_cycles(counts))
        return value * np.exp(1j * phase)

    def windowed_baseband(self, counts, width=1.0):
        """The signal averaged over a window of width band samples centred on each count.

        This is an integrating front end, a low-pass with its first null at
        fs / width. It keeps the sub-sample position of every edge in the sample
        values, which instantaneous sampling of square chips loses.
        """
        counts = np.asarray(counts, dtype=np.float64)
        units = 2 if self.boc else 1
        lower = units * self.chips(counts - width / 2)
        upper = units * self.chips(counts + width / 2)
        span = upper - lower
        if np.any(span >= 1) or np.any(span <= 0):
            raise ValueError("window must lie inside two chips")
        first = np.floor(lower).astype(np.int64)
        share = np.clip((upper - (first + 1)) / span, 0.0, 1.0)
        value = (1 - share) * self._unit_values(first, units) + share * self._unit_values(first + 1, units)
        phase = 2 * np.pi * (self.carrier_phase + self.carrier_cycles(counts))
        return value * np.exp(1j * phase)

    def _unit_values(self, unit, units):
        """Code, BOC, secondary and data sign of an unwrapped chip (or half-chip) number."""
        whole = unit // units
        period = whole // self.length
        value = chip_values(self.code)[whole - period * self.length].astype(np.float64)
        if self.boc:
            value *= np.where(unit % 2 == 0, 1.0, -1.0)
        if self.secondary is not None and len(self.secondary):
            value *= chip_values(self.secondary)[period % len(self.secondary)]
        if self.data is not None and len(self.data):
            value *= chip_values(self.data)[(period // self.periods_per_bit) % len(self.data)]
        return value


NOISE_SIGMA = 5.0


def amplitude(cn0_dbhz, sigma=NOISE_SIGMA):
    """Signal amplitude in level units for a C/N0 with complex noise of sigma per component."""
    return sigma * np.sqrt(2 * 10 ** (cn0_dbhz / 10) / SAMPLE_RATE)


def quantize(values):
    """Band code c (4-bit) whose level 2c+1 is nearest, clipped to -15..15."""
    return np.clip(np.floor(values / 2), -8, 7).astype(np.int64)


def band_samples(satellites, first, count, rng, sigma=NOISE_SIGMA, window=0.0):
    """4-bit I and Q codes for receiver counts first..first+count-1.

    A window above 0 averages each signal over that many band samples first.
    """
    counts = first + np.arange(count, dtype=np.int64)
    total = rng.normal(0.0, sigma, count) + 1j * rng.normal(0.0, sigma, count)
    for satellite in satellites:
        signal = satellite.windowed_baseband(counts, window) if window else satellite.baseband(counts)
        total = total + amplitude(satellite.cn0, sigma) * signal
    return quantize(total.real), quantize(total.imag)


def levels(codes):
    return 2 * np.asarray(codes, dtype=np.int64) + 1


def tracking_stream(codes_i, codes_q, band, valid=None):
    """Tracking samples from band codes that start at an even count.

    L1 sums the levels of each pair (even count first). A missing band sample
    counts as level 0.
    """
    level_i = levels(codes_i)
    level_q = levels(codes_q)
    if valid is not None:
        level_i = np.where(valid, level_i, 0)
        level_q = np.where(valid, level_q, 0)
    if band == BAND_L1:
        return level_i[0::2] + level_i[1::2], level_q[0::2] + level_q[1::2]
    return level_i, level_q


def truth_state(satellite, sample, k_aid, g_nom):
    """NCO state at tracking sample index sample that follows the truth.

    An L1 tracking sample stands for band time 2m + 1/2, an L5 one for m.
    """
    band = satellite.band
    track_rate = TRACK_RATE[band]
    count = 2 * sample + 0.5 if band == BAND_L1 else float(sample)
    cycles = satellite.carrier_phase + satellite.carrier_cycles(count)
    doppler = satellite.frequency(count)
    rate = satellite.rate + satellite.jerk * satellite.seconds(count)
    per_sample = doppler / track_rate + rate / track_rate ** 2 / 2
    chips = satellite.chips(count)
    whole = int(np.floor(chips))
    state = NcoState(
        phase=signed(int(round((cycles % 2 ** 31) * 2 ** 40)) << 24, 96),
        freq_p=signed(int(round(per_sample * 2 ** 64)), 64),
        rate_p=signed(int(round(rate / track_rate ** 2 * 2 ** 72)), 64),
        jerk=signed(int(round(satellite.jerk / track_rate ** 3 * BLOCK * 2 ** 72)), 32),
        period=wrap(whole // satellite.length, 32),
        chip=whole % satellite.length,
        frac=int((chips - whole) * 2 ** 40),
        sec_index=(whole // satellite.length) % max(1, 0 if satellite.secondary is None else len(satellite.secondary)),
    )
    freq = state.freq
    aided = (freq * k_aid) >> 62
    chip_rate = satellite.code_rate
    true_rate = chip_rate / track_rate * (1 + doppler / (CARRIER_RATIO[band] * chip_rate))
    state.code_seg = signed(int(round(true_rate * 2 ** 40)) - g_nom - aided, 32)
    return state
