"""Search slot: the bit-exact search of cpg_acqmf and cpg_acqpost, and the floating-point detector."""
import math
from dataclasses import dataclass, field

import numpy as np

from .codes import chip_values
from .nco import BAND_L1, BLOCK, COS_TABLE, ONE_CHIP, SIN_TABLE, Channel, NcoState, Schedule, code_rate, signed

MILLISECOND = {BAND_L1: 20460, 1: 40920}
DECIMATION = {BAND_L1: 10, 1: 2}
HYPOTHESES = 512
RATES = 4
BINS = 16
MASK48 = (1 << 48) - 1
CELL_MAX = (1 << 32) - 1


def round_away(value):
    return int(math.floor(abs(value) + 0.5)) * (1 if value >= 0 else -1)


TWIDDLE_COS = np.array([round_away(16384 * math.cos(2 * math.pi * t / 1024)) for t in range(1024)], dtype=np.int64)
TWIDDLE_SIN = np.array([round_away(16384 * math.sin(2 * math.pi * t / 1024)) for t in range(1024)], dtype=np.int64)


def saturate(values, counter):
    clamped = np.clip(values, -32768, 32767)
    counter[0] += int(np.count_nonzero(clamped != values))
    return clamped


@dataclass
class SearchConfig:
    """What the slot registers and the first segment give a search."""

    start_block: int
    coh_log2: int = 3
    noncoh: int = 0
    bin_spacing: int = 0
    rate_step: int = 0
    freq_o: int = 0
    rate_o: int = 0
    period: int = 0
    chip: int = 0
    frac: int = 0
    sec_index: int = 0
    sym_len: int = 1
    sym_phase: int = 0
    fe_shift: int = 0
    mf_shift: int = 0
    assist: np.ndarray = None
    segments: list = field(default_factory=list)

    @property
    def coherent(self):
        return 1 << min(max(self.coh_log2, 3), 7)

    @property
    def blocks(self):
        return self.noncoh + 1


@dataclass
class SearchResult:
    floor: int
    peaks: list
    cells: np.ndarray
    mf_saturations: int
    cell_saturations: int
    partial_sums: list = None
    # saturations counted at each partial sum, in partial-sum order
    mf_by_sum: list = None
    cell_by_sum: list = None

    def statistic(self):
        return self.peaks[0][0] / self.floor if self.floor else float("inf")


def back_off(state, target):
    """Start the code half a code step before C_S (floor(G / 2)), so that the
    replica at a window's middle sample stands for the window centre."""
    position = state.chip * ONE_CHIP + state.frac - (code_rate(state, target) >> 1)
    if position < 0:
        position += target.length * ONE_CHIP
        state.period = (state.period - 1) & 0xFFFFFFFF
        if target.sec_length:
            state.sec_index = (state.sec_index - 1) % target.sec_length
    state.chip, state.frac = divmod(position, ONE_CHIP)


class Search:
    """One search of a slot over its band's tracking stream."""

    def __init__(self, target, config):
        self.target = target
        self.config = config
        band = target.band
        self.band = band
        self.q = MILLISECOND[band]
        self.d = DECIMATION[band]
        self.l = self.q // self.d
        first, rest = config.segments[0], config.segments[1:]
        state = NcoState(phase=0, freq_p=signed(first.freq, 64), freq_o=config.freq_o,
                         rate_p=signed(first.rate, 64), rate_o=config.rate_o, jerk=signed(first.jerk, 32),
                         code_seg=signed(first.code, 32), code_dll=0, period=config.period, chip=config.chip,
                         frac=config.frac, sec_index=config.sec_index, pn=1)
        back_off(state, target)
        self.schedule = Schedule(start_block=config.start_block, state=state, segments=list(rest))
        self.channel = Channel(target, self.schedule)

    @property
    def first_sample(self):
        return BLOCK * self.config.start_block

    @property
    def milliseconds(self):
        return self.config.coherent * self.config.blocks

    def samples_needed(self):
        return self.milliseconds * self.q

    def front_end(self, samples_i, samples_q):
        """Decimated 4-bit levels x_j and replica r_j of the whole search."""
        count = self.samples_needed()
        first = self.first_sample
        self.channel.integrate(first + count + BLOCK)
        carrier, _, _, _ = self.channel.streams(first, first + count)
        samples_i = np.asarray(samples_i[:count], dtype=np.int64)
        samples_q = np.asarray(samples_q[:count], dtype=np.int64)
        wiped_i = samples_i * COS_TABLE[carrier] + samples_q * SIN_TABLE[carrier]
        wiped_q = samples_q * COS_TABLE[carrier] - samples_i * SIN_TABLE[carrier]
        sum_i = wiped_i.reshape(-1, self.d).sum(axis=1)
        sum_q = wiped_q.reshape(-1, self.d).sum(axis=1)
        shift = self.config.fe_shift
        level_i = 2 * np.clip(sum_i >> shift, -8, 7) + 1
        level_q = 2 * np.clip(sum_q >> shift, -8, 7) + 1
        return level_i, level_q, self.replica(count // self.d)

    def replica(self, count):
        config = self.config
        target = self.target
        middles = self.first_sample + self.d * np.arange(count, dtype=np.int64) + self.d // 2
        period, chip, frac, sec_index = self.channel.code_positions(middles)
        values = chip_values(target.code)[chip]
        if target.boc:
            values = np.where(frac >= (1 << 39), -values, values)
        if target.sec_length:
            values = values * chip_values(target.secondary)[sec_index]
        if config.assist is not None:
            epochs = (period - config.period) & 0xFFFFFFFF
            symbols = (config.sym_phase + epochs) // max(config.sym_len, 1)
            values = values * chip_values(config.assist)[symbols]
        return values.astype(np.int64)

    def matched_filter(self, level_i, level_q, replica):
        """16-bit partial sums PS_g[h] (I, Q) of every millisecond."""
        length = self.l
        history = np.concatenate((np.zeros(HYPOTHESES - 1, dtype=np.int64), replica))
        counter = [0]
        sums = []
        self.mf_by_sum = []
        shift = self.config.mf_shift
        for g in range(self.milliseconds):
            before = counter[0]
            window = history[g * length:g * length + length + HYPOTHESES - 1].astype(np.float64)
            # row h holds r_(j - h) for j of this millisecond
            matrix = np.lib.stride_tricks.sliding_window_view(window, length)[::-1]
            x_i = level_i[g * length:(g + 1) * length].astype(np.float64)
            x_q = level_q[g * length:(g + 1) * length].astype(np.float64)
            a_i = np.rint(matrix @ x_i).astype(np.int64)
            a_q = np.rint(matrix @ x_q).astype(np.int64)
            if shift > 0:
                a_i = (a_i + (1 << (shift - 1))) >> shift
                a_q = (a_q + (1 << (shift - 1))) >> shift
            sums.append((saturate(a_i, counter), saturate(a_q, counter)))
            self.mf_by_sum.append(counter[0] - before)
        self.mf_saturations = counter[0]
        return sums

    def steps(self):
        config = self.config
        u = config.bin_spacing * self.q
        rho = (config.rate_step * self.q * self.q) >> 24
        return u, rho

    def drift(self, block):
        u, rho = self.steps()
        k_aid = self.target.k_aid
        rate_drift = (rho * k_aid) >> 53
        freq_drift = (u * k_aid) >> 53
        n = self.config.coherent
        middle = block * n + n // 2
        bins = np.arange(BINS, dtype=object) - 8
        rates = np.arange(RATES, dtype=object) - 2
        delta = np.empty((RATES, BINS), dtype=np.int64)
        for r in range(RATES):
            for d in range(BINS):
                value = int(bins[d]) * freq_drift * middle + int(rates[r]) * rate_drift * middle * middle // 2
                delta[r, d] = (value + (1 << 31)) >> 32
        return delta

    def run(self, samples_i, samples_q, keep_partial_sums=False):
        level_i, level_q, replica = self.front_end(samples_i, samples_q)
        sums = self.matched_filter(level_i, level_q, replica)
        u, rho = self.steps()
        n = self.config.coherent
        bins = np.arange(BINS, dtype=np.int64) - 8
        rates = np.arange(RATES, dtype=np.int64) - 2
        cell_counter = [0]
        coherent_i = np.zeros((RATES, BINS, HYPOTHESES), dtype=np.int64)
        coherent_q = np.zeros((RATES, BINS, HYPOTHESES), dtype=np.int64)
        cells = np.zeros((RATES, BINS, HYPOTHESES), dtype=np.int64)
        cell_by_sum = []
        for g, (ps_i, ps_q) in enumerate(sums):
            before = cell_counter[0]
            block, k = divmod(g, n)
            chirp = [(int(rates[r]) * rho * g * (g + 1) // 2) for r in range(RATES)]
            phase = np.array([[(int(bins[d]) * u * k + chirp[r]) & MASK48 for d in range(BINS)]
                              for r in range(RATES)], dtype=object)
            index = np.array([[((int(phase[r, d]) + (1 << 37)) >> 38) % 1024 for d in range(BINS)]
                              for r in range(RATES)], dtype=np.int64)
            cos_t = TWIDDLE_COS[index][:, :, None]
            sin_t = TWIDDLE_SIN[index][:, :, None]
            v_i = (ps_i[None, None, :] * cos_t + ps_q[None, None, :] * sin_t + (1 << 13)) >> 14
            v_q = (ps_q[None, None, :] * cos_t - ps_i[None, None, :] * sin_t + (1 << 13)) >> 14
            if k == 0:
                coherent_i = saturate(v_i, cell_counter)
                coherent_q = saturate(v_q, cell_counter)
            else:
                coherent_i = saturate(coherent_i + v_i, cell_counter)
                coherent_q = saturate(coherent_q + v_q, cell_counter)
            if k == n - 1:
                power = (coherent_i * coherent_i + coherent_q * coherent_q) >> 6
                delta = self.drift(block)
                shifted = np.zeros_like(power)
                for r in range(RATES):
                    for d in range(BINS):
                        shift = int(delta[r, d])
                        source = np.arange(HYPOTHESES) - shift
                        valid = (source >= 0) & (source < HYPOTHESES)
                        shifted[r, d, valid] = power[r, d, source[valid]]
                if block == 0:
                    cells = shifted
                else:
                    total = cells + shifted
                    cell_counter[0] += int(np.count_nonzero(total > CELL_MAX))
                    cells = np.minimum(total, CELL_MAX)
            cell_by_sum.append(cell_counter[0] - before)
        floor = int(cells.sum()) >> 15
        peaks = top_eight(cells)
        return SearchResult(floor=floor, peaks=peaks, cells=cells, mf_saturations=self.mf_saturations,
                            cell_saturations=cell_counter[0], partial_sums=sums if keep_partial_sums else None,
                            mf_by_sum=self.mf_by_sum, cell_by_sum=cell_by_sum)


def top_eight(cells):
    """The eight largest cells in map order, an earlier cell ranking higher on a tie."""
    order = cells.reshape(-1)
    # map order is rate, bin, then hypothesis, which is this array's own order
    ranked = sorted(range(len(order)), key=lambda position: (-int(order[position]), position))[:8]
    peaks = []
    for position in ranked:
        power = int(order[position])
        if power == 0:
            peaks.append((0, 0, 0, 0))
            continue
        rate, rest = divmod(position, BINS * HYPOTHESES)
        bin_index, hypothesis = divmod(rest, HYPOTHESES)
        peaks.append((power, hypothesis, bin_index, rate))
    while len(peaks) < 8:
        peaks.append((0, 0, 0, 0))
    return peaks


def index_field(peak):
    _, hypothesis, bin_index, rate = peak
    return hypothesis | (bin_index << 9) | (rate << 13)


class FloatDetector:
    """The same search in floating point: exact wipe-off, no requantization or saturation."""

    def __init__(self, search):
        self.search = search

    def run(self, samples_i, samples_q):
        search = self.search
        config = search.config
        count = search.samples_needed()
        first = search.first_sample
        search.channel.integrate(first + count + BLOCK)
        phase = self.carrier_phase(first, count)
        rotation = np.exp(-2j * np.pi * phase)
        signal = (np.asarray(samples_i[:count], dtype=np.float64)
                  + 1j * np.asarray(samples_q[:count], dtype=np.float64)) * rotation
        decimated = signal.reshape(-1, search.d).sum(axis=1)
        replica = search.replica(count // search.d).astype(np.float64)
        length = search.l
        history = np.concatenate((np.zeros(HYPOTHESES - 1), replica))
        n = config.coherent
        u, rho = search.steps()
        bins = np.arange(BINS) - 8
        rates = np.arange(RATES) - 2
        cells = np.zeros((RATES, BINS, HYPOTHESES))
        coherent = np.zeros((RATES, BINS, HYPOTHESES), dtype=complex)
        for g in range(search.milliseconds):
            block, k = divmod(g, n)
            window = history[g * length:g * length + length + HYPOTHESES - 1]
            matrix = np.lib.stride_tricks.sliding_window_view(window, length)[::-1]
            partial = matrix @ decimated[g * length:(g + 1) * length]
            turns = (bins[None, :] * float(u) * k + rates[:, None] * float(rho) * g * (g + 1) / 2) / 2 ** 48
            coherent = (coherent if k else 0) + partial[None, None, :] * np.exp(-2j * np.pi * turns)[:, :, None]
            if k == n - 1:
                power = np.abs(coherent) ** 2
                delta = search.drift(block)
                shifted = np.zeros_like(power)
                for r in range(RATES):
                    for d in range(BINS):
                        source = np.arange(HYPOTHESES) - int(delta[r, d])
                        valid = (source >= 0) & (source < HYPOTHESES)
                        shifted[r, d, valid] = power[r, d, source[valid]]
                cells = shifted if block == 0 else cells + shifted
        self.cells = cells
        return cells.max() / cells.mean()

    def carrier_phase(self, first, count):
        """Carrier phase in cycles from the NCO's own P, without the table's quantization."""
        channel = self.search.channel
        phase = np.zeros(count)
        for piece in channel.pieces:
            lo = max(piece.first, first)
            hi = min(piece.last, first + count)
            if lo >= hi:
                continue
            state = piece.state
            steps = np.arange(lo - piece.first, hi - piece.first, dtype=np.float64)
            rate = ((state.rate_p >> 8) + (state.rate_o >> 8)) / 2 ** 64
            start = (state.phase % (1 << 64)) / 2 ** 64
            phase[lo - first:hi - first] = start + steps * state.freq / 2 ** 64 + steps * (steps - 1) / 2 * rate
        return phase % 1.0


def record_words(search, result, number=0, slot=0, map_written=False, status=0):
    """The 32 words of the result record."""
    config = search.config
    first = config.segments[0]
    band = search.band
    words = [0] * 32
    words[0] = ((number & 0xFFFF) | (status << 16) | (slot << 20) | (band << 21) | (int(map_written) << 22)
                | ((min(max(config.coh_log2, 3), 7)) << 24) | (int(config.assist is not None) << 27))
    words[1] = config.start_block & 0xFFFFFFFF
    words[2] = ((config.noncoh & 63) | ((config.mf_shift & 15) << 8) | ((config.fe_shift & 15) << 12)
                | ((config.sec_index & 0x7FF) << 16))
    words[3] = result.floor & 0xFFFFFFFF
    words[4] = config.bin_spacing & 0xFFFFFFFF
    words[5] = config.rate_step & 0xFFFFFFFF
    words[6] = min(result.mf_saturations, 65535) | (min(result.cell_saturations, 65535) << 16)
    for position, value in ((7, config.freq_o), (9, config.rate_o), (11, first.freq), (13, first.rate)):
        words[position] = value & 0xFFFFFFFF
        words[position + 1] = (value >> 32) & 0xFFFFFFFF
    words[15] = first.jerk & 0xFFFFFFFF
    words[16] = first.code & 0xFFFFFFFF
    words[17] = config.frac & 0xFFFFFFFF
    words[18] = ((config.frac >> 32) & 0xFF) | ((config.chip & 0x3FFF) << 8)
    words[19] = config.period & 0xFFFFFFFF
    for index, peak in enumerate(result.peaks):
        words[20 + index] = peak[0] & 0xFFFFFFFF
    for index in range(4):
        words[28 + index] = index_field(result.peaks[2 * index]) | (index_field(result.peaks[2 * index + 1]) << 16)
    return words
