"""Pulse blanker, notch stages and requantizer of one band, bit for bit."""
import copy
from collections import deque
from dataclasses import dataclass, field
from typing import List

import numpy as np

BLOCK_LOG2 = {"L1": 11, "L5": 10}
DELAY = 15

OFF, ADAPT, FIXED = 0, 1, 2
CLOSED, OPEN, HOLD = 0, 1, 2

D_W = 24
X_W = 16
Z_FRAC = 22
ZP_SHIFT = 8
ZMAG_ONE = 1 << 44
DETECT_SHIFT = 28
GAIN_MAX = 4095
REQ_SHIFT = 17
CODE_MIN, CODE_MAX = -8, 7
MASK32 = 0xFFFFFFFF

# register offsets of one band
R_BLANK_CTRL = 0x00
R_BLANK_THRESHOLD = 0x04
R_BLANK_RUN = 0x08
R_NOTCH_CTRL = (0x10, 0x20)
R_NOTCH_Z = (0x14, 0x24)
R_NOTCH_DETECT = (0x18, 0x28)
R_REQUANT_CTRL = 0x30
R_REQUANT_AUTO = 0x34
R_APPLY = 0x38
R_APPLY_STATUS = 0x3C
R_FORCE_OFFSET = 0x40
R_FORCE_BLOCK = 0x78
R_BLANKED = 0x80
R_PULSES = 0x84
R_OVERLOADS = 0x88
R_STATUS = 0x8C
R_NOTCH_STATE_Z = (0x90, 0xA0)
R_NOTCH_ZMAG = (0x94, 0xA4)
R_NOTCH_REFUSED = (0x98, 0xA8)
R_NOTCH_SAT = (0x9C, 0xAC)
R_GAIN = 0xB0
R_REQUANT_SAT = 0xB4
STAGED = (R_BLANK_CTRL, R_BLANK_THRESHOLD, R_BLANK_RUN) + tuple(
    offset for stage in range(2) for offset in (R_NOTCH_CTRL[stage], R_NOTCH_Z[stage], R_NOTCH_DETECT[stage])
) + (R_REQUANT_CTRL, R_REQUANT_AUTO)
BAND_BASE = {"L1": 0x8000, "L5": 0x8100}

PENDING, REFUSED, CANCELLED, FORCED = 1, 2, 4, 8


def rnd(value, shift):
    """Rounding shift: floor((v + 2^(s-1)) / 2^s), and v itself for s = 0."""
    if shift == 0:
        return value
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    """Clamp to a signed width; also says whether it clamped."""
    high = (1 << (width - 1)) - 1
    low = -(1 << (width - 1))
    if value > high:
        return high, 1
    if value < low:
        return low, 1
    return value, 0


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def field_get(word, high, low):
    return (word >> low) & ((1 << (high - low + 1)) - 1)


@dataclass
class NotchConfig:
    mode: int = OFF
    k: int = 6
    m: int = 22
    zp_re: int = 0
    zp_im: int = 0
    detect_on: int = 0x8000
    detect_off: int = 0x4000


@dataclass
class BandConfig:
    blank_en: bool = False
    pre: int = 0
    post: int = 0
    threshold: int = 200
    max_run: int = 0x1000
    release: int = 0x100
    notch: List[NotchConfig] = field(default_factory=lambda: [NotchConfig(), NotchConfig()])
    req_auto: bool = False
    gain: int = 256
    target: int = 0x40
    min_count: int = 512

    @classmethod
    def reset(cls):
        return cls()

    def to_registers(self):
        words = {
            R_BLANK_CTRL: int(bool(self.blank_en)) | (self.pre << 8) | (self.post << 16),
            R_BLANK_THRESHOLD: self.threshold,
            R_BLANK_RUN: self.max_run | (self.release << 16),
            R_REQUANT_CTRL: int(bool(self.req_auto)) | (self.gain << 4),
            R_REQUANT_AUTO: self.target | (self.min_count << 16),
        }
        for stage, notch in enumerate(self.notch):
            words[R_NOTCH_CTRL[stage]] = notch.mode | (notch.k << 4) | (notch.m << 8)
            words[R_NOTCH_Z[stage]] = (notch.zp_re & 0xFFFF) | ((notch.zp_im & 0xFFFF) << 16)
            words[R_NOTCH_DETECT[stage]] = notch.detect_on | (notch.detect_off << 16)
        return words

    @classmethod
    def from_registers(cls, words):
        config = cls()
        for offset, value in words.items():
            config.set_word(offset, value)
        return config

    def set_word(self, offset, value):
        """Take one staged word; False (and nothing changed) when it breaks a field's range or rule."""
        if not word_allowed(offset, value):
            return False
        if offset == R_BLANK_CTRL:
            self.blank_en = bool(value & 1)
            self.pre = field_get(value, 11, 8)
            self.post = field_get(value, 25, 16)
        elif offset == R_BLANK_THRESHOLD:
            self.threshold = field_get(value, 8, 0)
        elif offset == R_BLANK_RUN:
            self.max_run = field_get(value, 15, 0)
            self.release = field_get(value, 31, 16)
        elif offset == R_REQUANT_CTRL:
            self.req_auto = bool(value & 1)
            self.gain = field_get(value, 15, 4)
        elif offset == R_REQUANT_AUTO:
            self.target = field_get(value, 7, 0)
            self.min_count = field_get(value, 27, 16)
        else:
            for stage in range(2):
                notch = self.notch[stage]
                if offset == R_NOTCH_CTRL[stage]:
                    notch.mode = field_get(value, 1, 0)
                    notch.k = field_get(value, 7, 4)
                    notch.m = field_get(value, 13, 8)
                elif offset == R_NOTCH_Z[stage]:
                    notch.zp_re = signed(value, 16)
                    notch.zp_im = signed(value >> 16, 16)
                elif offset == R_NOTCH_DETECT[stage]:
                    notch.detect_on = field_get(value, 15, 0)
                    notch.detect_off = field_get(value, 31, 16)
        return True


def word_allowed(offset, value):
    """Range and rule checks of the staged words."""
    if offset == R_BLANK_THRESHOLD:
        return 2 <= field_get(value, 8, 0) <= 450
    if offset in R_NOTCH_CTRL:
        return (field_get(value, 1, 0) != 3 and 2 <= field_get(value, 7, 4) <= 8
                and 6 <= field_get(value, 13, 8) <= 40)
    if offset in R_NOTCH_Z:
        re, im = signed(value, 16), signed(value >> 16, 16)
        return re * re + im * im <= 1 << 28
    if offset in R_NOTCH_DETECT:
        return field_get(value, 31, 16) < field_get(value, 15, 0)
    if offset == R_REQUANT_CTRL:
        return field_get(value, 15, 4) >= 1
    if offset == R_REQUANT_AUTO:
        return field_get(value, 27, 16) <= 2048
    return offset in (R_BLANK_CTRL, R_BLANK_RUN)


class Entry:
    """One count in the blanker's delay line and through the later stages."""
    __slots__ = ("seq", "count", "present", "code_i", "code_q", "restart", "gap", "config",
                 "blanked", "overload")

    def __init__(self, seq, count, present, code_i, code_q, restart, gap, config):
        self.seq = seq
        self.count = count
        self.present = present
        self.code_i = code_i
        self.code_q = code_q
        self.restart = restart
        self.gap = gap
        self.config = config
        self.blanked = False
        self.overload = False


class Blanker:
    """Window state, the delay line and its reach-back."""

    def __init__(self):
        self.state = CLOSED
        self.post = 0
        self.run = 0
        self.release = 0
        self.barrier = 0
        self.seq = 0
        self.line = deque()

    def clear(self, entry):
        self.state = CLOSED
        self.post = self.run = self.release = 0
        self.barrier = entry.seq

    def enter(self, entry, config, start_over):
        """Handle an entering count. Returns (pulse, overload, the entry pushed out or None)."""
        pulse = overload = False
        if start_over:
            self.clear(entry)
        if not config.blank_en:
            self.state = CLOSED
            self.post = self.run = self.release = 0
        elif entry.present:
            level_i = 2 * entry.code_i + 1
            level_q = 2 * entry.code_q + 1
            hit = level_i * level_i + level_q * level_q >= config.threshold
            if self.state == HOLD:
                self.release = 0 if hit else self.release + 1
                if self.release >= config.release:
                    self.state = CLOSED
            elif self.state == OPEN and self.run >= config.max_run:
                entry.overload = True
                overload = True
                self.state = HOLD
                self.release = 0
                self.barrier = entry.seq
            elif self.state == OPEN and hit:
                entry.blanked = True
                self.post = config.post
                self.run += 1
            elif self.state == OPEN and self.post > 0:
                entry.blanked = True
                self.post -= 1
                self.run += 1
            elif self.state == OPEN:
                self.state = CLOSED
            elif hit:
                entry.blanked = True
                pulse = True
                self.state = OPEN
                self.post = config.post
                self.run = 1
                first = max(entry.seq - config.pre, self.barrier)
                for earlier in self.line:
                    if earlier.seq >= first and earlier.present:
                        earlier.blanked = True
        self.line.append(entry)
        leaving = self.line.popleft() if len(self.line) > DELAY else None
        return pulse, overload, leaving

    def flush(self):
        leaving = list(self.line)
        self.line.clear()
        return leaving


class Notch:
    """One notch stage in integer arithmetic."""

    def __init__(self, config=None):
        self.config = copy.copy(config or NotchConfig())
        self.applied = False
        self.z_re = self.z_im = self.zn_re = self.zn_im = 0
        self.d_re = self.d_im = 0
        self.refused = 0
        self.saturations = 0
        self.start_over()

    def programmed(self):
        return self.config.zp_re << ZP_SHIFT, self.config.zp_im << ZP_SHIFT

    def start_over(self):
        mode = self.config.mode
        if mode == OFF:
            self.z_re = self.z_im = 0
        else:
            self.z_re, self.z_im = self.programmed()
        self.zn_re, self.zn_im = self.z_re, self.z_im
        self.d_re = self.d_im = 0
        self.applied = mode == FIXED

    def shift_d(self, k_old, k_new):
        clamps = 0
        if k_new > k_old:
            self.d_re, c_re = sat(self.d_re << (k_new - k_old), D_W)
            self.d_im, c_im = sat(self.d_im << (k_new - k_old), D_W)
            clamps = c_re + c_im
        elif k_new < k_old:
            self.d_re = rnd(self.d_re, k_old - k_new)
            self.d_im = rnd(self.d_im, k_old - k_new)
        return clamps

    def take(self, config):
        old = self.config
        self.config = copy.copy(config)
        clamps = 0
        if config.mode == OFF:
            self.start_over()
        elif config.mode == ADAPT:
            if old.mode == ADAPT:
                clamps = self.shift_d(old.k, config.k)
            else:
                self.z_re, self.z_im = self.programmed()
                self.zn_re, self.zn_im = self.z_re, self.z_im
                self.d_re = self.d_im = 0
                self.applied = False
        else:
            self.z_re, self.z_im = self.programmed()
            self.zn_re, self.zn_im = self.z_re, self.z_im
            self.applied = True
            clamps = self.shift_d(old.k, config.k) if old.mode != OFF else 0
            if old.mode == OFF:
                self.d_re = self.d_im = 0
        return clamps

    def zmag(self):
        return self.z_re * self.z_re + self.z_im * self.z_im

    def decide(self):
        magnitude = self.zmag()
        if not self.applied and magnitude >= self.config.detect_on << DETECT_SHIFT:
            self.applied = True
        elif self.applied and magnitude < self.config.detect_off << DETECT_SHIFT:
            self.applied = False

    def product(self):
        p_re = rnd(self.z_re * self.d_re - self.z_im * self.d_im, Z_FRAC)
        p_im = rnd(self.z_re * self.d_im + self.z_im * self.d_re, Z_FRAC)
        return p_re, p_im

    def step(self, present, blanked, restart, config, block_start, x_re, x_im):
        """Order at one count. Returns (y_re, y_im, applied, refused, saturations of this count)."""
        refused = 0
        clamps = 0
        if restart:
            self.start_over()
        if config is not None:
            clamps += self.take(config)
        mode = self.config.mode
        if block_start and mode == ADAPT:
            self.decide()
        y_re, y_im = x_re, x_im
        if mode != OFF and present and blanked:
            p_re, p_im = self.product()
            self.z_re, self.z_im = self.zn_re, self.zn_im
            self.d_re, c_re = sat(p_re, D_W)
            self.d_im, c_im = sat(p_im, D_W)
            clamps += c_re + c_im
        elif mode != OFF and present:
            k = self.config.k
            p_re, p_im = self.product()
            self.z_re, self.z_im = self.zn_re, self.zn_im
            t_re, t_im = rnd(p_re, k), rnd(p_im, k)
            d_re, c0 = sat(x_re + p_re - t_re, D_W)
            d_im, c1 = sat(x_im + p_im - t_im, D_W)
            out_re, c2 = sat(x_re - t_re, X_W)
            out_im, c3 = sat(x_im - t_im, X_W)
            clamps += c0 + c1 + c2 + c3
            if mode == ADAPT:
                e_re = out_re * self.d_re + out_im * self.d_im
                e_im = out_im * self.d_re - out_re * self.d_im
                shift = self.config.m - 6
                zc_re = self.z_re + rnd(e_re, shift)
                zc_im = self.z_im + rnd(e_im, shift)
                if zc_re * zc_re + zc_im * zc_im <= ZMAG_ONE:
                    self.zn_re, self.zn_im = zc_re, zc_im
                else:
                    self.zn_re, self.zn_im = self.z_re, self.z_im
                    refused = 1
            self.d_re, self.d_im = d_re, d_im
            if self.applied:
                y_re, y_im = out_re, out_im
        self.refused += refused
        self.saturations += clamps
        return y_re, y_im, self.applied, refused, clamps

    def state_z_word(self):
        re, _ = sat(rnd(self.z_re, 8), 16)
        im, _ = sat(rnd(self.z_im, 8), 16)
        return (re & 0xFFFF) | ((im & 0xFFFF) << 16)

    def zmag_word(self):
        return (self.zmag() >> 14) & MASK32


class FloatNotch(Notch):
    """The same stage in floating point, in level units, without rounding or saturation."""

    def programmed(self):
        return self.config.zp_re / 2.0 ** 14, self.config.zp_im / 2.0 ** 14

    def shift_d(self, k_old, k_new):
        scale = 2.0 ** (k_new - k_old)
        self.d_re *= scale
        self.d_im *= scale
        return 0

    def decide(self):
        magnitude = self.zmag()
        if not self.applied and magnitude >= self.config.detect_on / 65536.0:
            self.applied = True
        elif self.applied and magnitude < self.config.detect_off / 65536.0:
            self.applied = False

    def step(self, present, blanked, restart, config, block_start, x_re, x_im):
        if restart:
            self.start_over()
        if config is not None:
            self.take(config)
        mode = self.config.mode
        if block_start and mode == ADAPT:
            self.decide()
        y_re, y_im = x_re, x_im
        if mode == OFF or not present:
            return y_re, y_im, self.applied, 0, 0
        z = complex(self.z_re, self.z_im)
        d = complex(self.d_re, self.d_im)
        p = z * d
        self.z_re, self.z_im = self.zn_re, self.zn_im
        z = complex(self.z_re, self.z_im)
        if blanked:
            self.d_re, self.d_im = p.real, p.imag
            return y_re, y_im, self.applied, 0, 0
        x = complex(x_re, x_im) / 256.0
        t = p * 2.0 ** -self.config.k
        d_next = x + p - t
        out = x - t
        refused = 0
        if mode == ADAPT:
            zc = z + out * d.conjugate() * 2.0 ** -self.config.m
            if abs(zc) ** 2 <= 1.0:
                self.zn_re, self.zn_im = zc.real, zc.imag
            else:
                refused = 1
                self.refused += 1
        self.d_re, self.d_im = d_next.real, d_next.imag
        if self.applied:
            y_re, y_im = out.real * 256.0, out.imag * 256.0
        return y_re, y_im, self.applied, refused, 0

    def state_z_word(self):
        return 0

    def zmag_word(self):
        return 0


class Requant:
    """Gain, code mapping and the AUTO gain loop."""

    def __init__(self, config=None):
        self.config = copy.copy(config or BandConfig())
        self.gain = self.config.gain
        self.total = 0
        self.samples = 0
        self.saturations = 0

    def code(self, value):
        code = (value * self.gain) >> REQ_SHIFT
        if code > CODE_MAX:
            return CODE_MAX, 1
        if code < CODE_MIN:
            return CODE_MIN, 1
        return code, 0

    def step(self, present, blanked, restart, config, block_start, y_re, y_im):
        """Order at one count. Returns (code_i, code_q, saturations of this count)."""
        if restart:
            self.gain = self.config.gain
            self.total = self.samples = 0
        if config is not None:
            if not (config.req_auto and self.config.req_auto):
                self.gain = config.gain
            self.config = copy.copy(config)
            self.total = self.samples = 0
        if block_start:
            if self.config.req_auto and self.samples >= self.config.min_count:
                step = max(self.gain >> 5, 1)
                mean = 8 * self.total
                expected = self.config.target * self.samples
                if mean > expected:
                    self.gain = max(self.gain - step, 1)
                elif mean < expected:
                    self.gain = min(self.gain + step, GAIN_MAX)
            self.total = self.samples = 0
        code_i, sat_i = self.code(y_re)
        code_q, sat_q = self.code(y_im)
        clamps = 0
        if present and not blanked:
            clamps = sat_i + sat_q
            self.saturations += clamps
            self.total += abs(2 * code_i + 1) + abs(2 * code_q + 1)
            self.samples += 1
        return code_i, code_q, clamps


class FloatRequant(Requant):
    def code(self, value):
        code = int(np.floor(value * self.gain / 2.0 ** REQ_SHIFT))
        return min(max(code, CODE_MIN), CODE_MAX), 0


class Record:
    """A count as it leaves the chain."""
    __slots__ = ("count", "present", "blanked", "code_i", "code_q", "raw_i", "raw_q", "restart", "gap",
                 "summary", "overload", "applied")

    def __init__(self, **values):
        for name in self.__slots__:
            setattr(self, name, values.get(name))

    def __repr__(self):
        return "Record(%s)" % ", ".join("%s=%r" % (name, getattr(self, name)) for name in self.__slots__)


class Chain:
    """One band's chain with its registers, pushed one count at a time."""

    notch_class = Notch
    requant_class = Requant

    def __init__(self, band):
        self.band = band
        self.block_log2 = BLOCK_LOG2[band]
        self.block_mask = (1 << self.block_log2) - 1
        self.staged = BandConfig.reset()
        self.force = BandConfig.reset()
        self.blanker = Blanker()
        self.notches = [self.notch_class(self.force.notch[0]), self.notch_class(self.force.notch[1])]
        self.requant = self.requant_class(self.force)
        self.pending = None
        self.apply_block = 0
        self.force_block = 0
        self.refused = self.cancelled = self.forced = False
        self.latest_block = 0
        self.switch_next = False
        self.blanked_count = 0
        self.pulses = 0
        self.overloads = 0
        self.summary_bits = 0
        self.switches = 0
        self.cancels = 0
        self.applied_changes = 0
        self.pulse_counts = []
        self.overload_counts = []
        self.change_counts = []

    def block_of(self, count):
        return (count >> self.block_log2) & MASK32

    # registers

    def write(self, offset, value):
        """A register write. Returns True for OKAY, False for an error answer."""
        value &= MASK32
        if offset == R_APPLY:
            self.apply(value)
            return True
        if offset in STAGED:
            return self.staged.set_word(offset, value)
        return False

    def apply(self, block, config=None):
        if config is not None:
            self.staged = copy.deepcopy(config)
        block &= MASK32
        if ((block - self.latest_block - 1) & MASK32) < 1 << 31:
            self.pending = block
            self.apply_block = block
            self.refused = self.cancelled = False
            return True
        self.refused = True
        return False

    def put_in_force(self, config):
        """Model-only start: the next count takes this configuration as if an APPLY named it."""
        self.staged = copy.deepcopy(config)
        self.switch_next = True

    def read(self, offset):
        """A register read: (value, True) or (0, False) for an error answer."""
        staged = self.staged.to_registers()
        force = self.force.to_registers()
        if offset in staged:
            return staged[offset], True
        if offset >= R_FORCE_OFFSET and offset - R_FORCE_OFFSET in force:
            return force[offset - R_FORCE_OFFSET], True
        words = self.status()
        if offset in words:
            return words[offset], True
        return 0, False

    def status(self):
        words = {R_APPLY: self.apply_block,
                 R_APPLY_STATUS: (PENDING if self.pending is not None else 0) | (REFUSED if self.refused else 0)
                 | (CANCELLED if self.cancelled else 0) | (FORCED if self.forced else 0),
                 R_FORCE_BLOCK: self.force_block,
                 R_BLANKED: self.blanked_count & MASK32,
                 R_PULSES: self.pulses & MASK32,
                 R_OVERLOADS: self.overloads & MASK32,
                 R_STATUS: int(self.notches[0].applied) | int(self.notches[1].applied) << 1
                 | int(self.blanker.state == OPEN) << 2 | int(self.blanker.state == HOLD) << 3,
                 R_GAIN: self.requant.gain,
                 R_REQUANT_SAT: self.requant.saturations & MASK32}
        for stage, notch in enumerate(self.notches):
            words[R_NOTCH_STATE_Z[stage]] = notch.state_z_word()
            words[R_NOTCH_ZMAG[stage]] = notch.zmag_word()
            words[R_NOTCH_REFUSED[stage]] = notch.refused & MASK32
            words[R_NOTCH_SAT[stage]] = notch.saturations & MASK32
        for offset, value in self.force.to_registers().items():
            words[R_FORCE_OFFSET + offset] = value
        return words

    # count stream

    def push(self, count, present, code_i, code_q, restart=False, gap=False):
        block = self.block_of(count)
        block_start = (count & self.block_mask) == 0
        if restart and self.pending is not None:
            self.pending = None
            self.cancelled = True
            self.cancels += 1
        switch = self.switch_next
        if self.pending is not None and block_start and block == self.pending:
            self.pending = None
            switch = True
        config = None
        if switch:
            self.switch_next = False
            self.switches += 1
            self.force = copy.deepcopy(self.staged)
            self.force_block = block
            self.forced = True
            config = self.force
        self.latest_block = block
        entry = Entry(self.blanker.seq, count, bool(present), int(code_i), int(code_q), bool(restart),
                      bool(gap), config)
        self.blanker.seq += 1
        pulse, overload, leaving = self.blanker.enter(entry, self.force, restart or switch)
        if pulse:
            self.pulses += 1
            self.pulse_counts.append(count)
        if overload:
            self.overloads += 1
            self.overload_counts.append(count)
        return self.leave(leaving) if leaving is not None else None

    def flush(self):
        return [self.leave(entry) for entry in self.blanker.flush()]

    def leave(self, entry):
        blanked = entry.present and entry.blanked
        if blanked:
            self.blanked_count += 1
        block_start = (entry.count & self.block_mask) == 0
        x_re = (2 * entry.code_i + 1) << 8
        x_im = (2 * entry.code_q + 1) << 8
        before = [notch.applied for notch in self.notches]
        for stage, notch in enumerate(self.notches):
            stage_config = entry.config.notch[stage] if entry.config is not None else None
            x_re, x_im, _, _, _ = notch.step(entry.present, blanked, entry.restart, stage_config, block_start,
                                             x_re, x_im)
        if [notch.applied for notch in self.notches] != before:
            self.applied_changes += 1
            self.change_counts.append(entry.count)
        code_i, code_q, _ = self.requant.step(entry.present, blanked, entry.restart, entry.config, block_start,
                                              x_re, x_im)
        if entry.restart:
            self.summary_bits = 0
        applied = tuple(notch.applied for notch in self.notches)
        self.summary_bits |= int(blanked) | int(applied[0]) << 1 | int(applied[1]) << 2 | int(entry.overload) << 3
        summary = None
        if (entry.count & self.block_mask) == self.block_mask:
            summary = self.summary_bits
            self.summary_bits = 0
        return Record(count=entry.count, present=entry.present, blanked=blanked, code_i=code_i, code_q=code_q,
                      raw_i=entry.code_i, raw_q=entry.code_q, restart=entry.restart, gap=entry.gap,
                      summary=summary, overload=entry.overload, applied=applied)


class FloatChain(Chain):
    """The same chain with the notch stages and the requantizer in floating point."""

    notch_class = FloatNotch
    requant_class = FloatRequant


RUN_FIELDS = ("count", "present", "blanked", "code_i", "code_q", "raw_i", "raw_q", "restart", "gap", "summary",
              "overload")


def run_chain(band, codes_i, codes_q, present, start_count=0, config=None, applies=(), restarts=(),
              chain_class=Chain):
    """Run a whole input through a chain. applies holds (index, block, config) taken just before input
    index; restarts holds indices, or (index, count) pairs where the count jumps. Output index n is the
    record of input index n, with the delay line flushed at the end."""
    chain = chain_class(band)
    if config is not None:
        chain.put_in_force(config)
    jumps = {}
    for item in restarts:
        if isinstance(item, (tuple, list)):
            jumps[int(item[0])] = int(item[1])
        else:
            jumps[int(item)] = None
    apply_at = {}
    for index, block, apply_config in applies:
        apply_at.setdefault(int(index), []).append((block, apply_config))
    total = len(codes_i)
    out = {name: np.zeros(total, dtype=np.int64) for name in RUN_FIELDS}
    out["summary"][:] = -1
    records = []
    count = start_count
    for index in range(total):
        for block, apply_config in apply_at.get(index, ()):
            chain.apply(block, apply_config)
        restart = index in jumps
        if restart and jumps[index] is not None:
            count = jumps[index]
        record = chain.push(count, bool(present[index]), int(codes_i[index]), int(codes_q[index]), restart)
        if record is not None:
            records.append(record)
        count += 1
    records.extend(chain.flush())
    for index, record in enumerate(records):
        for name in RUN_FIELDS:
            value = getattr(record, name)
            out[name][index] = -1 if value is None else int(value)
    out["chain"] = chain
    return out


# scenarios

@dataclass
class Scenario:
    length: int = 20000
    band: str = "L1"
    tone_mhz: float = 0.4
    tone_amp: float = 4.0
    noise: float = 2.0
    pulses: int = 20
    pulse_len: int = 30
    pulse_amp: float = 14.0
    missing: int = 10
    missing_len: int = 40
    restarts: int = 2
    configs: int = 4
    start_count: int = 0
    wide: bool = False
    seed: int = 0


def levels(rng, scenario):
    """Complex band levels of a tone in noise with pulses, and the present flags."""
    n = scenario.length
    phase = 2.0 * np.pi * scenario.tone_mhz / 40.92 * np.arange(n)
    signal = scenario.tone_amp * np.exp(1j * phase)
    signal = signal + rng.normal(0.0, scenario.noise, n) + 1j * rng.normal(0.0, scenario.noise, n)
    pulse = np.zeros(n, dtype=bool)
    for _ in range(scenario.pulses):
        first = int(rng.integers(0, n))
        width = int(rng.integers(1, max(scenario.pulse_len, 1) + 1))
        angle = rng.uniform(0.0, 2.0 * np.pi)
        signal[first:first + width] += scenario.pulse_amp * np.exp(1j * angle)
        pulse[first:first + width] = True
    present = np.ones(n, dtype=bool)
    for _ in range(scenario.missing):
        first = int(rng.integers(0, n))
        present[first:first + int(rng.integers(1, max(scenario.missing_len, 1) + 1))] = False
    return signal, present, pulse


def quantize(values):
    return np.clip(np.floor(values / 2.0), CODE_MIN, CODE_MAX).astype(np.int64)


def count_plan(rng, scenario):
    """Counts of the stream, restart flags and the indices that start a configuration."""
    block = 1 << BLOCK_LOG2[scenario.band]
    n = scenario.length
    restart_at = set(int(i) for i in rng.choice(np.arange(1, n), size=min(scenario.restarts, n - 1),
                                                replace=False)) if n > 1 else set()
    counts = np.zeros(n, dtype=np.int64)
    restart = np.zeros(n, dtype=bool)
    count = scenario.start_count
    for index in range(n):
        if index in restart_at:
            restart[index] = True
            count = int(rng.choice([0, int(rng.integers(0, 1 << 20)), block * int(rng.integers(0, 64))]))
        counts[index] = count
        count += 1
    starts = [index for index in range(1, n) if counts[index] % block == 0]
    chosen = sorted(int(i) for i in rng.choice(starts, size=min(scenario.configs, len(starts)), replace=False)) \
        if starts else []
    return counts, restart, [0] + chosen


def pick(rng, *choices):
    """One of (weight, value) pairs, a value drawn by a callable when it is one."""
    weights = np.array([weight for weight, _ in choices], dtype=float)
    value = choices[int(rng.choice(len(choices), p=weights / weights.sum()))][1]
    return int(value()) if callable(value) else int(value)


def random_blank(rng):
    config = BandConfig()
    config.blank_en = bool(rng.random() < 0.85)
    config.pre = int(rng.integers(0, 16))
    config.post = pick(rng, (1, 0), (1, 1), (6, lambda: rng.integers(2, 40)), (1, lambda: rng.integers(0, 1024)))
    config.threshold = pick(rng, (1, 2), (1, 450), (8, lambda: rng.integers(100, 300)),
                            (1, lambda: rng.integers(2, 451)))
    config.max_run = pick(rng, (1, 0), (1, 1), (6, lambda: rng.integers(2, 120)), (1, lambda: rng.integers(0, 65536)))
    config.release = pick(rng, (1, 0), (1, 1), (6, lambda: rng.integers(2, 120)), (1, lambda: rng.integers(0, 2000)))
    return config


def random_zp(rng, largest=1.0):
    radius = rng.uniform(0.0, largest) * (1 << 14)
    angle = rng.uniform(0.0, 2.0 * np.pi)
    re = int(np.floor(radius * np.cos(angle)))
    im = int(np.floor(radius * np.sin(angle)))
    while re * re + im * im > 1 << 28:
        re -= int(np.sign(re))
        im -= int(np.sign(im))
    return re, im


def random_notch(rng, scenario=None):
    notch = NotchConfig()
    notch.mode = int(rng.choice([OFF, ADAPT, ADAPT, ADAPT, FIXED]))
    notch.k = int(rng.integers(2, 9))
    notch.m = pick(rng, (1, 6), (1, 40), (2, lambda: rng.integers(6, 41)), (6, lambda: rng.integers(12, 24)))
    if notch.mode == FIXED and scenario is not None and rng.random() < 0.7:
        angle = 2.0 * np.pi * scenario.tone_mhz / 40.92
        notch.zp_re = int(round(np.cos(angle) * 16383))
        notch.zp_im = int(round(np.sin(angle) * 16383))
    else:
        notch.zp_re, notch.zp_im = random_zp(rng, float(rng.choice([0.0, 0.5, 1.0])))
    notch.detect_on = pick(rng, (1, 1), (1, 65535), (6, lambda: rng.integers(0x2000, 0xE000)))
    notch.detect_off = int(rng.integers(0, notch.detect_on))
    return notch


def random_requant(rng):
    config = BandConfig()
    config.req_auto = bool(rng.random() < 0.6)
    config.gain = pick(rng, (1, 1), (1, 4095), (2, 256), (1, lambda: rng.integers(1, 4096)),
                       (5, lambda: rng.integers(128, 600)))
    config.target = pick(rng, (1, 0), (1, 255), (8, lambda: rng.integers(20, 120)))
    config.min_count = pick(rng, (1, 0), (1, 2048), (6, lambda: rng.integers(0, 400)),
                            (2, lambda: rng.integers(0, 2049)))
    return config


def random_band(rng, scenario):
    config = random_blank(rng)
    config.notch = [random_notch(rng, scenario), random_notch(rng, scenario)]
    requant = random_requant(rng)
    config.req_auto, config.gain = requant.req_auto, requant.gain
    config.target, config.min_count = requant.target, requant.min_count
    return config


def idle_cycles(rng, least):
    if rng.random() < 0.5:
        return least
    return int(rng.integers(least, 41))


# per-stage vector files

def write_blank_vectors(handle, rng, scenario):
    signal, present, _ = levels(rng, scenario)
    codes_i, codes_q = quantize(signal.real), quantize(signal.imag)
    _, restart, switches = count_plan(rng, scenario)
    switches = set(switches)
    blanker = Blanker()
    config = None
    handle.write("# blanker vectors, seed %s\n" % scenario.seed)
    for index in range(scenario.length):
        if index in switches:
            config = random_blank(rng)
            handle.write("C %d %d %d %d %d %d\n" % (int(config.blank_en), config.pre, config.post, config.threshold,
                                                    config.max_run, config.release))
        entry = Entry(blanker.seq, index, bool(present[index]), int(codes_i[index]), int(codes_q[index]),
                      bool(restart[index]), False, None)
        blanker.seq += 1
        switch = index in switches
        pulse, overload, leaving = blanker.enter(entry, config, bool(restart[index]) or switch)
        if leaving is None:
            expected = "0 0 0 0 0 0"
        else:
            expected = "1 %d %d %d %d %d" % (int(leaving.present), leaving.code_i, leaving.code_q,
                                             int(leaving.present and leaving.blanked), int(leaving.overload))
        handle.write("S %d %d %d %d %d %d | %s %d %d\n" % (
            idle_cycles(rng, 0), int(entry.present), entry.code_i, entry.code_q, int(entry.restart), int(switch),
            expected, int(pulse), int(overload)))


def stage_inputs(rng, scenario):
    """Counts, flags and 16-bit inputs of a notch or requantizer stage."""
    signal, present, pulse = levels(rng, scenario)
    counts, restart, switches = count_plan(rng, scenario)
    if scenario.wide:
        values = signal * 256.0 * rng.uniform(1.0, 400.0 / max(abs(scenario.tone_amp) + 3 * scenario.noise, 1.0))
        x_re = np.clip(np.round(values.real), -32768, 32767).astype(np.int64)
        x_im = np.clip(np.round(values.imag), -32768, 32767).astype(np.int64)
    else:
        x_re = (2 * quantize(signal.real) + 1) << 8
        x_im = (2 * quantize(signal.imag) + 1) << 8
    blanked = pulse & present
    block_mask = (1 << BLOCK_LOG2[scenario.band]) - 1
    block_start = (counts & block_mask) == 0
    return present, blanked, restart, set(switches), block_start, x_re, x_im


def write_notch_vectors(handle, rng, scenario):
    present, blanked, restart, switches, block_start, x_re, x_im = stage_inputs(rng, scenario)
    notch = Notch()
    handle.write("# notch vectors, seed %s\n" % scenario.seed)
    for index in range(scenario.length):
        config = None
        if index in switches:
            config = random_notch(rng, scenario)
            handle.write("C %d %d %d %d %d %d %d\n" % (config.mode, config.k, config.m, config.zp_re, config.zp_im,
                                                       config.detect_on, config.detect_off))
        y_re, y_im, applied, refused, clamps = notch.step(bool(present[index]), bool(blanked[index]),
                                                          bool(restart[index]), config, bool(block_start[index]),
                                                          int(x_re[index]), int(x_im[index]))
        handle.write("S %d %d %d %d %d %d %d %d | %d %d %d %d %d %d %d %d %d\n" % (
            idle_cycles(rng, 5 if present[index] else 0), int(present[index]), int(blanked[index]),
            int(restart[index]), int(config is not None), int(block_start[index]), x_re[index], x_im[index],
            y_re, y_im, int(blanked[index]), int(applied), notch.z_re, notch.z_im, notch.zmag(), refused, clamps))


def write_requant_vectors(handle, rng, scenario):
    present, blanked, restart, switches, block_start, y_re, y_im = stage_inputs(rng, scenario)
    requant = Requant()
    handle.write("# requantizer vectors, seed %s\n" % scenario.seed)
    for index in range(scenario.length):
        config = None
        if index in switches:
            config = random_requant(rng)
            handle.write("C %d %d %d %d\n" % (int(config.req_auto), config.gain, config.target, config.min_count))
        code_i, code_q, clamps = requant.step(bool(present[index]), bool(blanked[index]), bool(restart[index]),
                                              config, bool(block_start[index]), int(y_re[index]), int(y_im[index]))
        handle.write("S %d %d %d %d %d %d %d %d | %d %d %d %d\n" % (
            idle_cycles(rng, 0), int(present[index]), int(blanked[index]), int(restart[index]),
            int(config is not None), int(block_start[index]), y_re[index], y_im[index], code_i, code_q,
            requant.gain, clamps))


STAGE_WRITERS = {"blank": write_blank_vectors, "notch": write_notch_vectors, "requant": write_requant_vectors}


def write_stage_vectors(stage, seed, path, scenario):
    rng = np.random.default_rng(seed)
    scenario.seed = seed
    with open(path, "w") as handle:
        STAGE_WRITERS[stage](handle, rng, scenario)
    print("%s vectors: %d counts, seed %d, %s" % (stage, scenario.length, seed, path))
    return 0
