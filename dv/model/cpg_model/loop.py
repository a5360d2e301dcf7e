"""Tracking loop of one channel in fixed point: intake, discriminators, filters, locks."""
from dataclasses import dataclass

from .defs import DEFS
from .nco import Correction, signed, wrap

CORDIC_ANGLES = (2097152, 1238021, 654136, 332050, 166669, 83416, 41718, 20860,
                 10430, 5215, 2608, 1304, 652, 326, 163, 81)
LOG_TABLE = (0, 17, 34, 51, 67, 84, 100, 115, 131, 146, 161, 176, 191, 206, 220, 234,
             248, 262, 276, 289, 302, 315, 328, 341, 354, 367, 379, 391, 403, 415, 427, 439,
             451, 462, 474, 485, 496, 507, 518, 529, 540, 550, 561, 571, 582, 592, 602, 612,
             622, 632, 642, 652, 661, 671, 680, 690, 699, 708, 717, 726, 735, 744, 753, 762)

MODE_OFF, MODE_FLL, MODE_FLL_PLL, MODE_PLL = 0, 1, 2, 3
CARRIER_SCALAR, CARRIER_AIDED, CARRIER_EXTERNAL = 0, 1, 2
AID_CODE, AID_RECORD = 1, 8
TAP_EARLY, TAP_PROMPT, TAP_LATE, TAP_NOISE = 1, 2, 3, 5
SUM_W = 41
HALF = 1 << 22


def highest_bit(value):
    return value.bit_length() - 1


def log_db(value):
    """10 log10(value) in 2^-8 dB from the 64-entry table."""
    top = highest_bit(value)
    fraction = (value >> (top - 6)) & 63 if top >= 6 else (value << (6 - top)) & 63
    return ((top * 197283) >> 8) + LOG_TABLE[fraction]


def normalize(values):
    """Scale a set of values so that the largest magnitude lies in [2^20, 2^21]."""
    top = highest_bit(0 if not values else max_or(values))
    if top > 20:
        return [value >> (top - 20) for value in values]
    return [value << (20 - top) for value in values]


def max_or(values):
    combined = 0
    for value in values:
        combined |= abs(value)
    return combined


def cordic(x0, y0):
    """Vectoring CORDIC: returns (magnitude times gain, angle in 2^-24 cycle)."""
    if x0 < 0:
        x, y, z = -x0, -y0, 1 << 23
    else:
        x, y, z = x0, y0, 0
    x, y = signed(x, 24), signed(y, 24)
    for index in range(16):
        if y >= 0:
            x, y, z = x + (y >> index), y - (x >> index), z + CORDIC_ANGLES[index]
        else:
            x, y, z = x - (y >> index), y + (x >> index), z - CORDIC_ANGLES[index]
        x, y, z = signed(x, 24), signed(y, 24), wrap(z, 24)
    return x, signed(z, 24)


def divide(early, late):
    """Normalized early minus late in 2^-16, by the linear-mode CORDIC."""
    total = early + late
    if total == 0:
        return 0
    remainder = early - late
    result = 0
    for index in range(1, 17):
        if remainder >= 0:
            remainder -= total >> index
            result += 1 << (16 - index)
        else:
            remainder += total >> index
            result -= 1 << (16 - index)
    return signed(result, 18)


def fold_half(angle):
    return ((angle + HALF) % (1 << 23)) - HALF


def linear_phase(quadrature, amplitude):
    """Q_P over 2 pi aS in 2^-24 cycle, by a linear-mode CORDIC."""
    scaled_q, scaled_a = normalize([quadrature, amplitude])
    divisor = (scaled_a * 205887) >> 15
    phase = 0
    remainder = scaled_q
    for index in range(2, 25):
        if remainder >= 0:
            remainder -= divisor >> index
            phase += 1 << (24 - index)
        else:
            remainder += divisor >> index
            phase -= 1 << (24 - index)
    return phase


def term(gain, shift, value):
    """A filter term, rounded to the coefficient's shift."""
    if shift == 0:
        return gain * value
    return (gain * value + (1 << (shift - 1))) >> shift


@dataclass
class LoopGlobals:
    cn0_avg: int = 5
    amp_avg: int = 5
    lock_avg: int = 3
    pl_ratio: int = 24
    lock_in: int = 8
    lock_out: int = 16
    fl_thresh: int = 838861
    cl_thresh: int = 6400
    bs_thresh: int = 16
    mm_window: int = 128
    mm_thresh: int = 44


@dataclass
class LoopChannelConfig:
    int_len: int = 1
    sym_len: int = 20
    assist_en: bool = False
    assist_start: int = 0
    cn0_offset: int = 7680
    k_pp: int = 0
    k_pi: int = 0
    k_pr: int = 0
    k_ff: int = 0
    k_fr: int = 0
    k_dp: int = 0
    k_di: int = 0
    s_pp: int = 0
    s_pi: int = 0
    s_pr: int = 0
    s_ff: int = 0
    s_fr: int = 0
    s_dp: int = 0
    s_di: int = 0

    @property
    def length(self):
        return min(max(self.int_len, 1), 20)

    @property
    def symbol(self):
        return min(max(self.sym_len, 1), 20)


def coefficients(pll_bw, fll_bw, dll_bw, interval, sample_rate, spacing_chips):
    """Coefficients and shifts from loop bandwidths, as the tracking-loop section designs them."""
    w0 = pll_bw / 0.7845
    wf = fll_bw / 0.53
    values = dict(
        pp=2.4 * w0 * 2 ** 40 / sample_rate,
        pi=1.1 * w0 ** 2 * interval * 2 ** 40 / sample_rate,
        pr=w0 ** 3 * interval * 2 ** 48 / sample_rate ** 2,
        ff=1.414 * wf * 2 ** 40 / sample_rate,
        fr=wf ** 2 * 2 ** 48 / sample_rate ** 2,
        dp=4 * dll_bw * (1 - spacing_chips / 2) * 2 ** 40 / sample_rate * 2 ** -16,
    )
    fields = {}
    for name, value in values.items():
        if value == 0:
            fields["k_" + name], fields["s_" + name] = 0, 0
            continue
        shift = 0
        while abs(value) * 2 ** (shift + 1) < 2 ** 31 and shift < 63:
            shift += 1
        fields["k_" + name] = int(round(value * 2 ** shift))
        fields["s_" + name] = shift
    fields["k_di"], fields["s_di"] = 0, 0
    return fields


@dataclass
class Status:
    cn0: int
    phase_lock: bool
    freq_lock: bool
    code_lock: bool
    bit_sync: bool
    lost: bool
    mismatch: bool
    underrun: bool
    costas: bool
    block: int = 0
    period: int = 0
    aided: bool = False

    def word(self):
        bits = DEFS
        word = self.cn0 & 0xFFFF
        for name, value in (("PHASE_LOCK", self.phase_lock), ("FREQ_LOCK", self.freq_lock),
                            ("CODE_LOCK", self.code_lock), ("BIT_SYNC", self.bit_sync),
                            ("LOST", self.lost), ("WIPE_MISMATCH", self.mismatch),
                            ("ASSIST_UNDERRUN", self.underrun), ("COSTAS", self.costas),
                            ("AIDED", self.aided)):
            if value:
                word |= 1 << bits["LSTAT_" + name]
        return word


class LockDetector:
    def __init__(self):
        self.flag = False
        self.count = 0

    def update(self, passed, lock_in, lock_out):
        lock_in = max(lock_in, 1)
        lock_out = max(lock_out, 1)
        if not self.flag:
            if passed:
                self.count = wrap(self.count + 1, 8)
                if self.count >= lock_in:
                    self.flag, self.count = True, 0
            else:
                self.count = 0
        else:
            if not passed:
                self.count = wrap(self.count + 1, 8)
                if self.count >= lock_out:
                    self.flag, self.count = False, 0
            else:
                self.count = 0


def aiding_gates(word, mode):
    """PLL, FLL and DLL terms switched on by an aiding word in a loop mode."""
    carrier = (word >> 1) & 3
    pll = carrier == CARRIER_AIDED or (carrier == CARRIER_SCALAR and mode in (MODE_FLL_PLL, MODE_PLL))
    fll = carrier == CARRIER_SCALAR and mode in (MODE_FLL, MODE_FLL_PLL)
    dll = mode != MODE_OFF and not word & AID_CODE
    return pll, fll, dll


def is_aided(word):
    return bool(word & 7)


def block_reached(block, pending_block):
    return wrap(block - pending_block, 32) < 1 << 31


@dataclass
class DiscRecord:
    """One discriminator record as the loop forms it (before the ring)."""

    channel: int
    run: int
    seq: int
    aiding: int
    gate_pll: bool
    gate_fll: bool
    gate_dll: bool
    fe_valid: bool
    int_len: int
    mode: int
    wiped: bool
    lost: int
    lstat: int
    block: int
    count: int
    period: int
    phi: int
    fe: int
    disc_code: int
    prompt_i: int
    prompt_q: int
    noise: int
    dfreq: int
    drate: int
    dcode: int
    code_dll: int = 0
    freq_o: int = 0
    rate_o: int = 0

    FIELDS = ("channel", "run", "seq", "aiding", "gate_pll", "gate_fll", "gate_dll", "fe_valid", "int_len",
              "mode", "wiped", "lost", "lstat", "block", "count", "period", "phi", "fe", "disc_code",
              "prompt_i", "prompt_q", "noise", "dfreq", "drate", "dcode", "code_dll", "freq_o", "rate_o")

    def pack(self):
        """The 1024-bit ring entry, word w in bits 32w + 31:32w."""
        return DEFS.pack("DREC", **{name: int(getattr(self, name)) for name in self.FIELDS})

    @classmethod
    def unpack(cls, entry):
        values = {name: DEFS.unpack("DREC", entry, name) for name in cls.FIELDS}
        for name in ("gate_pll", "gate_fll", "gate_dll", "fe_valid", "wiped"):
            values[name] = bool(values[name])
        return cls(**values)


class LoopChannel:
    """One channel of cpg_loop, fed with its good and bad dumps in order."""

    def __init__(self, channel, config, globals_, mode, run, symbols=None, word=0):
        self.channel = channel
        self.config = config
        self.globals = globals_
        self.mode = mode
        self.run = run
        self.symbols = symbols
        self.corrections = []
        self.statuses = []
        self.records = []
        # aiding word in force, and the pending word with its block
        self.active = True
        self.word = word
        self.pending = None
        self.words_used = []
        self.sticky_mismatch = False
        self.detections = 0
        self.counters = dict(dumps=0, stale=0, partial=0, invalid=0, integrations=0, discarded=0)
        # intake
        self.previous_sign = None
        self.histogram = [0] * 20
        self.bit_sync = False
        self.edge = 0
        self.sums = None
        self.count = 0
        self.wiped = True
        self.underrun = False
        # integration stage
        self.previous = None
        self.tp_prev = 0
        self.td_prev = 0
        self.amplitude = None
        self.sequence = 0
        self.window = 0
        self.mismatches = 0
        self.fallback = False
        self.power = None
        self.averages = None
        self.phase_lock = LockDetector()
        self.freq_lock = LockDetector()
        self.code_lock = LockDetector()
        self.code_lock_seen = False

    def dump(self, dump):
        """Process one dump; returns a Correction when an integration writes one."""
        flags = dump.flags
        self.counters["dumps"] += 1
        if not self.active:
            return None
        if dump.run != self.run:
            self.counters["stale"] += 1
            return None
        if flags & (1 << DEFS["DFLAG_PARTIAL"]):
            self.counters["partial"] += 1
            return None
        if flags & ((1 << DEFS["DFLAG_INVALID"]) | (1 << DEFS["DFLAG_OVERRUN"])):
            self.counters["invalid"] += 1
            return None
        period = dump.period
        config = self.config

        # timing
        assisted = config.assist_en and period >= config.assist_start
        if assisted:
            reference = wrap(period - config.assist_start, 33)
        elif self.bit_sync:
            reference = period + 20 - self.edge
        else:
            reference = period
        position = reference % config.length

        # data wipe
        sums = [list(pair) for pair in dump.sums]
        wiped = False
        underrun = False
        if assisted:
            symbol = wrap(period - config.assist_start, 32) // config.symbol
            if self.symbols is None or symbol >= len(self.symbols):
                underrun = not self.fallback
            elif not self.fallback:
                wiped = True
                if self.symbols[symbol]:
                    for tap in (TAP_EARLY, TAP_PROMPT, TAP_LATE):
                        sums[tap] = [-sums[tap][0], -sums[tap][1]]

        # integration
        taps = [sums[TAP_EARLY], sums[TAP_PROMPT], sums[TAP_LATE], sums[TAP_NOISE]]
        if position == 0:
            self.sums = [list(pair) for pair in taps]
            self.count = 1
            self.wiped = wiped
            self.underrun = underrun
        else:
            if self.sums is None:
                self.sums = [[0, 0] for _ in range(4)]
            for index in range(4):
                for part in range(2):
                    self.sums[index][part] = signed(self.sums[index][part] + taps[index][part], SUM_W)
            self.count += 1
            self.wiped = self.wiped and wiped
            self.underrun = self.underrun or underrun
        integration = None
        if position == config.length - 1:
            complete = self.count == config.length
            self.count = 0
            if complete:
                integration = (period, wrap(dump.block + 2, 32), dump)
            else:
                self.counters["discarded"] += 1

        # bit sync, on the raw prompt, last so that a new edge counts from the next dump
        if not self.bit_sync:
            sign = 1 if dump.sums[TAP_PROMPT][0] < 0 else 0
            if (self.previous_sign is not None and self.previous_sign[1] == wrap(period - 1, 32)
                    and self.previous_sign[0] != sign):
                bin_index = period % 20
                self.histogram[bin_index] = wrap(self.histogram[bin_index] + 1, 8)
                threshold = max(self.globals.bs_thresh, 1)
                if self.histogram[bin_index] == threshold:
                    others = [value for index, value in enumerate(self.histogram) if index != bin_index]
                    if all(value <= threshold >> 1 for value in others):
                        self.bit_sync = True
                        self.edge = bin_index
                    else:
                        self.histogram = [0] * 20
            self.previous_sign = (sign, period)

        if integration is not None:
            return self.integrate(*integration)
        return None

    def integrate(self, end_period, due, dump):
        config = self.config
        glob = self.globals
        early, prompt, late, noise = self.sums
        wiped = self.wiped
        self.counters["integrations"] += 1

        # discriminators
        prompt_i, prompt_q = normalize(prompt)
        _, theta = cordic(prompt_i, prompt_q)
        if not wiped:
            phi = fold_half(theta)
        elif self.phase_lock.flag and self.amplitude is not None and self.amplitude > 0:
            phi = linear_phase(prompt[1], self.amplitude)
        else:
            phi = theta
        freq_error = 0
        freq_valid = False
        if self.previous is not None and wrap(end_period - self.previous[2], 32) == config.length:
            freq_valid = True
            difference = theta - self.previous[0]
            freq_error = signed(difference, 24) if (wiped and self.previous[1]) else fold_half(difference)
        early_i, early_q, late_i, late_q = normalize(early + late)
        early_mag, _ = cordic(early_i, early_q)
        late_mag, _ = cordic(late_i, late_q)
        code_error = divide(early_mag, late_mag)

        # aiding word and gating
        if self.pending is not None and block_reached(dump.block, self.pending[1]):
            self.word = self.pending[0]
            self.pending = None
        word = self.word
        aided = is_aided(word)
        self.words_used.append((dump.block, word))
        pll, fll, dll = aiding_gates(word, self.mode)

        # filters and correction
        p_k = phi if pll else 0
        f_k = freq_error if fll else 0
        d_k = code_error if dll else 0

        proportional = term(config.k_pp, config.s_pp, p_k)
        code_term = term(config.k_dp, config.s_dp, d_k)
        dfreq = signed(proportional - self.tp_prev + term(config.k_pi, config.s_pi, p_k)
                       + term(config.k_ff, config.s_ff, f_k), 64)
        drate = signed(term(config.k_pr, config.s_pr, p_k) + term(config.k_fr, config.s_fr, f_k), 48)
        dcode = signed(code_term - self.td_prev + term(config.k_di, config.s_di, d_k), 32)
        self.tp_prev = proportional
        self.td_prev = signed(code_term, 32)
        correction = None
        if self.mode != MODE_OFF:
            self.sequence = wrap(self.sequence + 1, 8)
            correction = Correction(seq=self.sequence, run=self.run, block=due, dfreq=dfreq,
                                    drate=drate, dcode=dcode, visible_block=due)
            self.corrections.append(correction)

        # wipe mismatch
        if self.mode != MODE_OFF and freq_valid and wiped and self.previous[1]:
            self.window += 1
            if abs(freq_error) >= 1 << 22:
                self.mismatches += 1
            if self.mismatches > glob.mm_thresh:
                if not aided:
                    self.fallback = True
                self.sticky_mismatch = True
                self.detections += 1
                self.window = self.mismatches = 0
            elif self.window >= max(glob.mm_window, 1):
                self.window = self.mismatches = 0
        self.previous = (theta, wiped, end_period)

        # averages and C/N0
        reduced = [value >> 12 for value in prompt + noise]
        amplitude_input = prompt[0] if wiped else abs(prompt[0])
        if self.amplitude is None:
            self.amplitude = amplitude_input
        else:
            self.amplitude = self.amplitude + ((amplitude_input - self.amplitude) >> glob.amp_avg)
        prompt_power = reduced[0] ** 2 + reduced[1] ** 2
        noise_power = reduced[2] ** 2 + reduced[3] ** 2
        if self.power is None:
            self.power = [prompt_power, noise_power]
        else:
            self.power = [wrap(average + ((sample - average) >> glob.cn0_avg), 64)
                          for average, sample in zip(self.power, (prompt_power, noise_power))]
        signal_power, floor = self.power
        if signal_power > floor > 0:
            cn0 = log_db(signal_power - floor) - log_db(floor) - log_db(config.length) + signed(config.cn0_offset, 16)
            cn0 = min(max(cn0, 0), 65535)
        else:
            cn0 = 0

        # lock detectors
        magnitudes = (abs(reduced[0]), abs(reduced[1]))
        if self.averages is None:
            self.averages = list(magnitudes)
        else:
            self.averages = [wrap(average + ((sample - average) >> glob.lock_avg), 29)
                             for average, sample in zip(self.averages, magnitudes)]
        self.phase_lock.update(16 * self.averages[0] > glob.pl_ratio * self.averages[1],
                               glob.lock_in, glob.lock_out)
        self.freq_lock.update(freq_valid and abs(freq_error) <= glob.fl_thresh, glob.lock_in, glob.lock_out)
        self.code_lock.update(cn0 >= glob.cl_thresh, glob.lock_in, glob.lock_out)
        if self.code_lock.flag:
            self.code_lock_seen = True
        status = Status(cn0=cn0, phase_lock=self.phase_lock.flag, freq_lock=self.freq_lock.flag,
                        code_lock=self.code_lock.flag, bit_sync=self.bit_sync,
                        lost=self.code_lock_seen and not self.code_lock.flag, mismatch=self.fallback,
                        underrun=self.underrun, costas=not wiped, block=dump.block, period=end_period,
                        aided=aided)
        self.statuses.append(status)

        if word & AID_RECORD:
            self.records.append(DiscRecord(
                channel=self.channel, run=self.run, seq=self.sequence, aiding=word, gate_pll=pll, gate_fll=fll,
                gate_dll=dll, fe_valid=freq_valid, int_len=config.length, mode=self.mode, wiped=wiped, lost=0,
                lstat=status.word(), block=dump.block, count=getattr(dump, "count", 0), period=end_period,
                phi=phi, fe=freq_error, disc_code=code_error, prompt_i=prompt[0], prompt_q=prompt[1],
                noise=self.power[1], dfreq=dfreq, drate=drate, dcode=dcode, freq_o=dump.freq_o,
                rate_o=dump.rate_o, code_dll=dump.code_dll))
        return correction

    def aiding(self, word, block):
        """An accepted AIDING command: the word waits for its block."""
        self.pending = (word, wrap(block, 32))

    def clear_word(self):
        """STOP, LOST or a time break."""
        self.word = 0
        self.pending = None
