"""Band samples with pulses and tones for the mitigation chain."""
import math
from dataclasses import dataclass, field

import numpy as np

from . import codes
from .nco import BAND_L1, BAND_L5
from .signal import SAMPLE_RATE, Satellite, quantize

PERIOD = 40920
CHUNK = 1 << 20

# quantizer loading: RMS of the I part in levels
RMS_LEVELS = 5.0

# half-amplitude width to the standard deviation of a Gaussian amplitude
FWHM_SIGMA = 2 * math.sqrt(2 * math.log(2))


@dataclass
class Pulses:
    """Pairs of Gaussian pulses at random times (Poisson arrivals)."""

    peak_db: float = 30.0
    width: float = 3.5e-6
    spacing: float = 12e-6
    rate: float = 3000.0
    frequency: float = 0.0

    @property
    def sigma(self):
        return self.width / FWHM_SIGMA * SAMPLE_RATE

    def mean_power(self, noise_power):
        """Average power of the pulse train, for the gain rule."""
        energy = 10 ** (self.peak_db / 10) * noise_power * self.sigma * math.sqrt(math.pi)
        return 2 * energy * self.rate / SAMPLE_RATE


@dataclass
class Tone:
    """A CW from its onset on, which may hop to a new frequency once."""

    jn_db: float
    frequency: float
    onset: float = 0.0
    hop_time: float = None
    hop_frequency: float = None

    def power(self, noise_power):
        return 10 ** (self.jn_db / 10) * noise_power

    def onset_count(self):
        return int(round(self.onset * SAMPLE_RATE))

    def hop_count(self):
        return None if self.hop_time is None else int(round(self.hop_time * SAMPLE_RATE))


@dataclass
class BandScenario:
    band: str
    seconds: float
    seed: int
    cn0: float = 45.0
    doppler: float = 1370.0
    prn: int = 7
    tones: list = field(default_factory=list)
    pulses: Pulses = None
    # False: the gain loop leaves the pulses out, as one reading blanked samples as missing would
    pulses_in_gain: bool = True
    rms_levels: float = RMS_LEVELS

    @property
    def band_id(self):
        return BAND_L1 if self.band == "L1" else BAND_L5

    @property
    def counts(self):
        return PERIOD * int(round(self.seconds * 1000))

    def clean(self):
        """The same satellite and noise without any interference."""
        return BandScenario(self.band, self.seconds, self.seed, self.cn0, self.doppler, self.prn)

    def satellite(self):
        if self.band == "L1":
            code = codes.ca_code(self.prn)
        else:
            code = codes.random_code(10230, np.random.default_rng([self.seed, 7]))
        return Satellite(band=self.band_id, code=code, doppler=self.doppler, cn0=self.cn0,
                         carrier_phase=0.3, code_phase=17.25, prn=self.prn)

    def gain(self):
        """Level per unit of noise amplitude, set as the gain loop would settle.

        We take the mean power of the whole input with every interferer on (a
        gain loop averaging over many milliseconds settles there) and put the
        RMS of its I part at rms_levels.
        """
        noise = 2.0
        total = noise * (1 + 10 ** (self.cn0 / 10) / SAMPLE_RATE)
        total += sum(tone.power(noise) for tone in self.tones)
        if self.pulses is not None and self.pulses_in_gain:
            total += self.pulses.mean_power(noise)
        return self.rms_levels / math.sqrt(total / 2)

    def pulse_centres(self):
        """Count of every pulse centre, in order, and a random carrier phase for each."""
        if self.pulses is None:
            return np.zeros(0), np.zeros(0)
        rng = np.random.default_rng([self.seed, 1])
        margin = 10 * self.pulses.sigma
        span = self.counts + 2 * margin
        pairs = rng.poisson(self.pulses.rate * span / SAMPLE_RATE)
        first = np.sort(rng.uniform(-margin, self.counts + margin, pairs))
        centres = np.concatenate([first, first + self.pulses.spacing * SAMPLE_RATE])
        phases = rng.uniform(0, 2 * np.pi, 2 * pairs)
        order = np.argsort(centres)
        return centres[order], phases[order]

    def samples(self):
        """Codes I and Q of every count."""
        satellite = self.satellite()
        gain = self.gain()
        noise_rng = np.random.default_rng([self.seed, 0])
        tone_rng = np.random.default_rng([self.seed, 2])
        tone_phases = [tone_rng.uniform(0, 2 * np.pi, 2) for _ in self.tones]
        centres, phases = self.pulse_centres()
        amplitude = math.sqrt(2 * 10 ** (self.cn0 / 10) / SAMPLE_RATE)
        codes_i = np.empty(self.counts, dtype=np.int8)
        codes_q = np.empty(self.counts, dtype=np.int8)
        for first in range(0, self.counts, CHUNK):
            count = min(CHUNK, self.counts - first)
            counts = first + np.arange(count, dtype=np.int64)
            total = noise_rng.normal(0.0, 1.0, count) + 1j * noise_rng.normal(0.0, 1.0, count)
            total += amplitude * satellite.baseband(counts)
            for tone, phase in zip(self.tones, tone_phases):
                total += tone_wave(tone, counts, phase, math.sqrt(tone.power(2.0)))
            if self.pulses is not None:
                total += pulse_wave(self.pulses, centres, phases, counts)
            values = gain * total
            codes_i[first:first + count] = quantize(values.real)
            codes_q[first:first + count] = quantize(values.imag)
        return codes_i, codes_q


def tone_wave(tone, counts, phases, amplitude):
    """The tone at counts, with its own phase before and after the hop."""
    wave = np.zeros(len(counts), dtype=np.complex128)
    onset = tone.onset_count()
    hop = tone.hop_count()
    on = counts >= onset
    if hop is None:
        before = on
    else:
        before = on & (counts < hop)
        after = counts >= hop
        wave[after] = np.exp(1j * (2 * np.pi * tone.hop_frequency / SAMPLE_RATE * counts[after]
                                   + phases[1]))
    wave[before] = np.exp(1j * (2 * np.pi * tone.frequency / SAMPLE_RATE * counts[before]
                                + phases[0]))
    return amplitude * wave


def pulse_wave(pulses, centres, phases, counts):
    """Sum of the pulses that reach into counts."""
    wave = np.zeros(len(counts), dtype=np.complex128)
    sigma = pulses.sigma
    reach = 8 * sigma
    first, last = counts[0], counts[-1]
    low = np.searchsorted(centres, first - reach)
    high = np.searchsorted(centres, last + reach)
    peak = math.sqrt(10 ** (pulses.peak_db / 10) * 2.0)
    step = 2 * np.pi * pulses.frequency / SAMPLE_RATE
    for centre, phase in zip(centres[low:high], phases[low:high]):
        start = max(first, int(math.floor(centre - reach)))
        stop = min(last + 1, int(math.ceil(centre + reach)))
        local = np.arange(start, stop, dtype=np.float64)
        envelope = np.exp(-((local - centre) ** 2) / (2 * sigma ** 2))
        wave[start - first:stop - first] += peak * envelope * np.exp(1j * (phase + step * local))
    return wave

