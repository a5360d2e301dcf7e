#!/usr/bin/env python3
"""Cases of the cpg_fe_mit testbench: the stream, register steps and expected outputs from the model."""
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import numpy as np  # noqa: E402

from cpg_model import mitigation as mit  # noqa: E402

BANDS = ("L1", "L5")
STATUS_OFFSETS = (mit.R_APPLY, mit.R_APPLY_STATUS, mit.R_FORCE_BLOCK, mit.R_BLANKED, mit.R_PULSES,
                  mit.R_OVERLOADS, mit.R_STATUS) + mit.R_NOTCH_STATE_Z + mit.R_NOTCH_ZMAG + mit.R_NOTCH_REFUSED \
    + mit.R_NOTCH_SAT + (mit.R_GAIN, mit.R_REQUANT_SAT)
CONTROL_OFFSETS = mit.STAGED + tuple(mit.R_FORCE_OFFSET + offset for offset in mit.STAGED) + (
    mit.R_APPLY, mit.R_APPLY_STATUS, mit.R_FORCE_BLOCK)
STATUS_ONLY = tuple(offset for offset in STATUS_OFFSETS if offset not in CONTROL_OFFSETS)


class Case:
    """Drives the model as the testbench drives the design and writes the steps."""

    def __init__(self, build, seed, path):
        self.build = build
        self.bands = BANDS if build == "l1l5" else BANDS[:1]
        self.chains = {band: mit.Chain(band) for band in self.bands}
        self.rng = np.random.default_rng(seed)
        self.handle = open(path, "w")
        self.every_code = False
        self.count = 0
        self.pushes = 0
        self.overload_pushes = 0
        self.stage_pushes = [0, 0]
        self.outputs = 0
        self.applies = [0, 0]
        self.shadow = None
        self.tone = None
        self.tone_sums = None
        self.handle.write("# mitigation chain case, build %s, seed %d\n" % (build, seed))

    def note(self, text):
        self.handle.write("N %s\n" % text)

    def pause(self, cycles):
        self.handle.write("P %d\n" % cycles)

    def push(self, samples, restart=False, gap=False, count=None, idle=0):
        """One count; samples maps a band to (present, code_i, code_q)."""
        if count is not None:
            self.count = count
        fields = []
        for band in BANDS:
            present, code_i, code_q = samples.get(band, (False, 0, 0))
            fields.append("%d %d %d" % (int(present), code_i, code_q))
        self.handle.write("I %d %d %d %d %s\n" % (idle, self.count, int(restart), int(gap), " ".join(fields)))
        records = {}
        overload = False
        changes = [False, False]
        for band, chain in self.chains.items():
            present, code_i, code_q = samples.get(band, (False, 0, 0))
            overloads = chain.overloads
            applied = [notch.applied for notch in chain.notches]
            records[band] = chain.push(self.count, present, code_i, code_q, restart, gap)
            if band == "L1" and self.shadow is not None:
                self.add_tone(records[band], self.shadow.push(self.count, present, code_i, code_q, restart, gap))
            overload |= chain.overloads != overloads
            for stage in range(2):
                changes[stage] |= chain.notches[stage].applied != applied[stage]
        self.overload_pushes += int(overload)
        for stage in range(2):
            self.stage_pushes[stage] += int(changes[stage])
        if records["L1"] is not None:
            self.expect(records)
        self.count += 1
        self.pushes += 1

    def follow_tone(self, tone_mhz):
        """Also run L1 through the floating-point chain and sum the tone at both outputs."""
        self.shadow = mit.FloatChain("L1")
        self.tone = 2.0 * np.pi * tone_mhz / 40.92
        self.tone_sums = [[0j, 0], [0j, 0], [0j, 0]]

    def add_tone(self, record, shadow):
        if record is None or shadow is None or not record.present or record.blanked:
            return
        turn = np.exp(-1j * self.tone * record.count)
        for which, (code_i, code_q) in enumerate(((record.code_i, record.code_q), (shadow.code_i, shadow.code_q),
                                                  (record.raw_i, record.raw_q))):
            self.tone_sums[which][0] += complex(2 * code_i + 1, 2 * code_q + 1) * turn
            self.tone_sums[which][1] += 1

    def tone_note(self, what):
        powers = [abs(total / max(number, 1)) ** 2 for total, number in self.tone_sums]
        self.note("model %s: L1 tone power %.4f, floating point %.4f, input %.4f" % (what, *powers))
        self.tone_sums = [[0j, 0], [0j, 0], [0j, 0]]

    def expect(self, records):
        first = records["L1"]
        fields = ["O %d %d %d" % (first.count, int(first.restart), int(first.gap))]
        summaries = []
        for band in BANDS:
            record = records.get(band)
            if record is None:
                fields.append("0 0 0 0 0 0 0")
                summaries.append("0 0")
                continue
            compare = self.every_code or (record.present and not record.blanked)
            fields.append("%d %d %d %d %d %d %d" % (int(record.present), int(record.blanked), record.code_i,
                                                    record.code_q, record.raw_i, record.raw_q, int(compare)))
            summaries.append("0 0" if record.summary is None else "1 %d" % record.summary)
        self.handle.write("%s %s\n" % (" ".join(fields), " ".join(summaries)))
        self.outputs += 1

    def write(self, band, offset, value):
        value &= mit.MASK32
        chain = self.chains.get(band)
        okay = chain.write(offset, value) if chain is not None else False
        if band == "L1" and self.shadow is not None:
            self.shadow.write(offset, value)
        if chain is not None and offset == mit.R_APPLY:
            self.applies[0 if chain.refused else 1] += 1
        self.handle.write("W %d %d %d\n" % (mit.BAND_BASE[band] + offset, value, int(not okay)))
        return okay

    def read(self, band, offset):
        chain = self.chains.get(band)
        value, okay = chain.read(offset) if chain is not None else (0, False)
        self.handle.write("R %d %d %d\n" % (mit.BAND_BASE[band] + offset, value, int(not okay)))

    def stage(self, band, config):
        for offset, value in config.to_registers().items():
            self.write(band, offset, value)

    def block(self, band):
        return self.chains[band].latest_block

    def read_control(self):
        for band in BANDS:
            for offset in CONTROL_OFFSETS:
                self.read(band, offset)

    def finish(self):
        self.pause(400)
        for band in BANDS:
            for offset in CONTROL_OFFSETS + STATUS_ONLY:
                self.read(band, offset)
        self.handle.write("X %d %d %d\n" % (self.overload_pushes, max(self.stage_pushes), sum(self.stage_pushes)))
        self.handle.close()
        words = ["%d counts, %d outputs, APPLY %d refused %d accepted" % (
            self.pushes, self.outputs, self.applies[0], self.applies[1])]
        for band, chain in self.chains.items():
            words.append("%s switches %d cancelled %d blanked %d pulses %d overloads %d refused %d/%d "
                         "sat %d/%d/%d gain %d changes %d" % (
                             band, chain.switches, chain.cancels, chain.blanked_count, chain.pulses, chain.overloads,
                             chain.notches[0].refused, chain.notches[1].refused, chain.notches[0].saturations,
                             chain.notches[1].saturations, chain.requant.saturations, chain.requant.gain,
                             chain.applied_changes))
        return "; ".join(words)


class Signal:
    """Codes of both bands: a tone in noise with pulses, and missing runs."""

    def __init__(self, rng, tone_mhz=0.4, tone_amp=4.0, noise=2.0, pulse_rate=0.0, pulse_len=30, pulse_amp=14.0,
                 missing_rate=0.0, missing_len=40):
        self.rng = rng
        self.tone = 2.0 * np.pi * tone_mhz / 40.92
        self.tone_amp = tone_amp
        self.noise = noise
        self.pulse_rate = pulse_rate
        self.pulse_len = pulse_len
        self.pulse_amp = pulse_amp
        self.missing_rate = missing_rate
        self.missing_len = missing_len
        self.pulse_left = {band: 0 for band in BANDS}
        self.pulse_value = {band: 0j for band in BANDS}
        self.missing_left = {band: 0 for band in BANDS}
        self.phase = {band: rng.uniform(0.0, 2.0 * np.pi) for band in BANDS}

    def sample(self, band, count):
        rng = self.rng
        if self.missing_left[band] == 0 and rng.random() < self.missing_rate:
            self.missing_left[band] = int(rng.integers(1, self.missing_len + 1))
        level = self.tone_amp * np.exp(1j * (self.tone * count + self.phase[band]))
        if self.noise:
            level += complex(rng.normal(0.0, self.noise), rng.normal(0.0, self.noise))
        if self.pulse_left[band] == 0 and rng.random() < self.pulse_rate:
            self.pulse_left[band] = int(rng.integers(1, self.pulse_len + 1))
            self.pulse_value[band] = self.pulse_amp * np.exp(1j * rng.uniform(0.0, 2.0 * np.pi))
        if self.pulse_left[band]:
            self.pulse_left[band] -= 1
            level += self.pulse_value[band]
        code_i = int(min(max(np.floor(level.real / 2.0), -8), 7))
        code_q = int(min(max(np.floor(level.imag / 2.0), -8), 7))
        present = True
        if self.missing_left[band]:
            self.missing_left[band] -= 1
            present = False
        return present, code_i, code_q

    def samples(self, count):
        return {band: self.sample(band, count) for band in BANDS}


def idle(rng, busy=0.7):
    if rng.random() < busy:
        return 0
    if rng.random() < 0.001:
        return int(rng.integers(1000, 4000))
    return int(rng.choice([1, 2, 3, 5, 8, int(rng.integers(0, 40))]))


def run(case, signal, counts, gap_rate=0.0, busy=0.7):
    """Push counts of a signal, with runs filled for a gap now and then."""
    gap_left = 0
    for _ in range(counts):
        if gap_left == 0 and case.rng.random() < gap_rate:
            gap_left = int(case.rng.integers(1, 300))
        samples = signal.samples(case.count)
        gap = gap_left > 0
        if gap:
            gap_left -= 1
            samples = {band: (False, 0, 0) for band in BANDS}
        case.push(samples, gap=gap, idle=idle(case.rng, busy))


def base_config():
    return mit.BandConfig.reset()


def tone_notch(k=6, m=16, detect_on=0x2000, detect_off=0x1000):
    return mit.NotchConfig(mode=mit.ADAPT, k=k, m=m, detect_on=detect_on, detect_off=detect_off)


def apply_next(case, config, ahead=1):
    """Stage a configuration on every band and put it in force a block or more ahead."""
    for band in BANDS:
        case.stage(band, config)
        block = case.block(band) + ahead if band in case.chains else 5
        case.write(band, mit.R_APPLY, block)


# tests

def test_identity(case):
    case.every_code = True
    signal = Signal(case.rng, tone_amp=6.0, noise=4.0, pulse_rate=0.002, missing_rate=0.003)
    case.count = int(case.rng.integers(0, 1 << 20))
    run(case, signal, 9000, gap_rate=0.0005)
    case.push(signal.samples(0), restart=True, count=0)
    run(case, signal, 5000, gap_rate=0.0005)
    case.push(signal.samples(0), restart=True, count=(1 << 43) - 3000)
    run(case, signal, 4000)
    apply_next(case, base_config())
    run(case, signal, 7000, gap_rate=0.0005)
    case.push(signal.samples(0), restart=True, count=17)
    run(case, signal, 3000)


def random_config(case, signal):
    scenario = mit.Scenario(tone_mhz=signal.tone * 40.92 / 2.0 / np.pi)
    config = mit.random_band(case.rng, scenario)
    for notch in config.notch:
        if notch.mode == mit.ADAPT and case.rng.random() < 0.7:
            notch.m = int(case.rng.integers(12, 20))
            notch.detect_on = int(case.rng.integers(0x1000, 0x8000))
            notch.detect_off = int(case.rng.integers(0, notch.detect_on))
    return config


def test_random(case):
    rng = case.rng
    signal = Signal(rng, tone_mhz=float(rng.uniform(-8.0, 8.0)), tone_amp=float(rng.uniform(2.0, 9.0)),
                    noise=float(rng.uniform(0.5, 4.0)), pulse_rate=0.002, missing_rate=0.002)
    case.count = int(rng.choice([0, int(rng.integers(0, 1 << 30)), (0xFFFFFFFE << 11) - 4000]))
    run(case, signal, 1500)
    for _ in range(int(rng.integers(12, 16))):
        for band in BANDS:
            action = rng.random()
            if band not in case.chains:
                if action < 0.3:
                    case.write(band, mit.R_APPLY, int(rng.integers(0, 1 << 32)))
            elif action < 0.6 and case.chains[band].pending is None:
                case.stage(band, random_config(case, signal))
                if rng.random() < 0.2:
                    case.write(band, mit.R_BLANK_THRESHOLD, int(rng.choice([0, 1, 451, 511])))
                case.write(band, mit.R_APPLY, case.block(band) + int(rng.choice([1, 1, 2, 3])))
            elif action < 0.7:
                case.write(band, mit.R_APPLY, case.block(band) - int(rng.integers(0, 3)))
        if rng.random() < 0.15:
            case.push(signal.samples(0), restart=True,
                      count=int(rng.choice([0, int(rng.integers(0, 1 << 24)), case.count + 5000])))
        run(case, signal, int(rng.integers(2000, 5000)), gap_rate=0.0003)
    case.pause(20)
    case.read_control()
    run(case, signal, 3000)


def test_apply_refused(case):
    signal = Signal(case.rng, tone_amp=3.0, noise=2.0)
    case.count = (0xFFFFFFFE << 11) + 100
    run(case, signal, 500)
    stage = base_config()
    stage.notch[0] = tone_notch()
    stage.gain = 300
    for band in BANDS:
        case.stage(band, stage)
    case.pause(10)
    for band in BANDS:
        if band not in case.chains:
            case.write(band, mit.R_APPLY, 0)
            continue
        current = case.block(band)
        for block in (current, current - 1, current + (1 << 31) + 1, current - 12345, current + (1 << 31) + 77):
            case.write(band, mit.R_APPLY, block)
            case.pause(4)
            case.read(band, mit.R_APPLY_STATUS)
            case.read(band, mit.R_APPLY)
            case.read(band, mit.R_FORCE_OFFSET + mit.R_REQUANT_CTRL)
    run(case, signal, 5000)
    case.pause(10)
    case.read_control()
    for band in case.chains:
        case.write(band, mit.R_APPLY, case.block(band) + (1 << 31))
        case.pause(4)
        case.read(band, mit.R_APPLY_STATUS)
        case.write(band, mit.R_APPLY, case.block(band) + 1)
    run(case, signal, 5000)
    case.pause(10)
    case.read_control()
    for band in case.chains:
        case.write(band, mit.R_APPLY, case.block(band))
        case.pause(4)
        case.read(band, mit.R_APPLY_STATUS)
    run(case, signal, 3000)


def test_apply_cancel(case):
    signal = Signal(case.rng, tone_amp=3.0, noise=2.0, pulse_rate=0.001)
    case.count = 1 << 36
    run(case, signal, 3000)
    stage = base_config()
    stage.blank_en = True
    stage.pre = 4
    stage.post = 8
    stage.threshold = 150
    for band in BANDS:
        case.stage(band, stage)
        case.write(band, mit.R_APPLY, case.block(band) + 2 if band in case.chains else 0)
    run(case, signal, 1000)
    case.push(signal.samples(0), restart=True, count=1000)
    case.pause(10)
    case.read_control()
    run(case, signal, 6000)
    case.pause(10)
    case.read_control()
    for band in case.chains:
        case.write(band, mit.R_APPLY, case.block(band) + 1)
    case.pause(10)
    case.read_control()
    size = 1 << mit.BLOCK_LOG2["L1"]
    next_start = (case.count // size + 1) * size
    while case.count < next_start - 40:
        case.push(signal.samples(case.count))
    for band in case.chains:
        case.write(band, mit.R_APPLY, (next_start + 5 * size) >> mit.BLOCK_LOG2[band])
    case.pause(10)
    case.read_control()
    case.push(signal.samples(0), restart=True, count=next_start + 5 * size)
    case.pause(10)
    case.read_control()
    run(case, signal, 4000)
    for band in case.chains:
        case.write(band, mit.R_APPLY, case.block(band) - 1)
    case.pause(10)
    case.read_control()
    for band in case.chains:
        case.write(band, mit.R_APPLY, case.block(band) + 2)
    run(case, signal, 6000)


def locked_config():
    """Blanker on, stage 0 adapting to the tone, stage 1 fixed away from it, AUTO gain."""
    config = base_config()
    config.blank_en = True
    config.pre = 6
    config.post = 12
    config.threshold = 180
    config.max_run = 200
    config.release = 40
    config.notch[0] = tone_notch(k=6, m=18)
    angle = 2.0 * np.pi * -3.1 / 40.92
    config.notch[1] = mit.NotchConfig(mode=mit.FIXED, k=5, m=18, zp_re=int(round(np.cos(angle) * 16000)),
                                      zp_im=int(round(np.sin(angle) * 16000)))
    config.req_auto = True
    config.target = 40
    config.min_count = 300
    return config


def test_restart_line(case):
    signal = Signal(case.rng, tone_mhz=0.4, tone_amp=6.0, noise=1.5, pulse_rate=0.0015, pulse_len=20)
    case.count = (1 << 40) + 1234
    run(case, signal, 2000, busy=1.0)
    apply_next(case, locked_config())
    run(case, signal, 12000, busy=1.0)
    for target in (5, (1 << 40) + 777, 0):
        while case.count % 2048 in range(2040, 2048) or case.count % 2048 < 20:
            case.push(signal.samples(case.count), idle=0)
        for _ in range(10):
            case.push(signal.samples(case.count), idle=0)
        pulse = (True, 7, 7)
        samples = signal.samples(target)
        samples["L1"] = pulse
        case.push(samples, restart=True, count=target, idle=0)
        for offset in range(1, 6):
            samples = signal.samples(case.count)
            if offset == 3:
                samples = {band: pulse for band in BANDS}
            case.push(samples, idle=0)
        run(case, signal, 6000, busy=1.0)
    case.pause(10)
    case.read_control()


def test_blank_threshold(case):
    signal = Signal(case.rng, tone_mhz=1.1, tone_amp=float(np.sqrt(50.0)), noise=0.0)
    case.count = 3 * 2048 - 600
    run(case, signal, 600)
    for threshold, pre, post in ((50, 2, 0), (51, 0, 1), (49, 15, 3), (34, 3, 0), (35, 1, 2), (2, 0, 0),
                                 (450, 5, 5)):
        config = base_config()
        config.blank_en = True
        config.threshold = threshold
        config.pre = pre
        config.post = post
        config.max_run = 5
        config.release = 3
        apply_next(case, config)
        run(case, signal, 2048 + int(case.rng.integers(0, 500)))
    signal.noise = 0.6
    run(case, signal, 3000)


def test_coast(case):
    signal = Signal(case.rng, tone_mhz=0.4, tone_amp=5.0, noise=1.5, pulse_rate=0.004, pulse_len=40,
                    pulse_amp=22.0)
    case.count = 0
    case.follow_tone(0.4)
    run(case, signal, 500)
    config = locked_config()
    config.notch[1] = mit.NotchConfig()
    config.req_auto = False
    config.max_run = 400
    config.threshold = 160
    apply_next(case, config)
    run(case, signal, 20000)
    case.tone_note("first half")
    run(case, signal, 20000)
    case.tone_note("second half")
    chain = case.chains["L1"]
    case.note("model: L1 stage 0 applied %d, z %d %d, blanked %d" % (
        int(chain.notches[0].applied), chain.notches[0].z_re, chain.notches[0].z_im, chain.blanked_count))


def test_auto_gain(case):
    signal = Signal(case.rng, tone_amp=0.0, noise=5.0, pulse_rate=0.01, pulse_len=60, pulse_amp=20.0,
                    missing_rate=0.0005, missing_len=3000)
    case.count = 1 << 24
    run(case, signal, 1000)
    config = base_config()
    config.blank_en = True
    config.pre = 8
    config.post = 20
    config.threshold = 120
    config.max_run = 1000
    config.release = 10
    config.req_auto = True
    config.gain = 200
    config.target = 48
    config.min_count = 512
    apply_next(case, config)
    run(case, signal, 30000, gap_rate=0.0002)
    config.target = 90
    config.min_count = 1500
    apply_next(case, config)
    run(case, signal, 20000, gap_rate=0.0002)
    config.min_count = 0
    config.target = 20
    apply_next(case, config)
    run(case, signal, 12000, gap_rate=0.0004)


def test_k_change(case):
    signal = Signal(case.rng, tone_mhz=-1.7, tone_amp=7.0, noise=1.0)
    case.count = 5 << 11
    case.follow_tone(-1.7)
    run(case, signal, 200)
    config = base_config()
    config.notch[0] = tone_notch(k=4, m=17)
    config.notch[1] = tone_notch(k=6, m=17)
    apply_next(case, config)
    run(case, signal, 14000)
    case.tone_note("K 4 and 6")
    for k0, k1 in ((8, 2), (2, 8), (3, 5), (7, 7), (5, 3)):
        config.notch[0].k = k0
        config.notch[1].k = k1
        apply_next(case, config)
        run(case, signal, 5000)
        case.tone_note("K %d and %d" % (k0, k1))
        case.pause(10)
        case.read_control()


def missing_everywhere():
    return {band: (False, 0, 0) for band in BANDS}


def test_edges(case):
    """APPLY on a filled first count, restarts on missing counts and close together."""
    rng = case.rng
    signal = Signal(rng, tone_mhz=2.3, tone_amp=6.0, noise=2.0, pulse_rate=0.003, pulse_len=12)
    case.count = 7 * 2048 + 100
    run(case, signal, 1000)
    config = locked_config()
    config.pre = 15
    config.post = 3
    apply_next(case, config)
    run(case, signal, 6000)
    size = 1 << mit.BLOCK_LOG2["L1"]
    while (case.count + 20) % size:
        case.push(signal.samples(case.count), idle=idle(rng))
    config.notch[0].k = 8
    config.min_count = 0
    apply_next(case, config)
    for _ in range(60):
        case.push(missing_everywhere(), gap=True)
    run(case, signal, 3000)
    while (case.count + 1) % size:
        case.push(signal.samples(case.count), idle=idle(rng))
    config.notch[0].k = 3
    config.blank_en = False
    apply_next(case, config)
    run(case, signal, 3000)
    case.push(missing_everywhere(), restart=True, count=333)
    run(case, signal, 5)
    samples = signal.samples(0)
    samples["L1"] = (True, -8, 7)
    case.push(samples, restart=True, count=1 << 50)
    run(case, signal, 3000, busy=1.0)
    config.blank_en = True
    config.threshold = 2
    config.max_run = 0
    config.release = 0
    apply_next(case, config, ahead=2)
    run(case, signal, 2 * size)
    for _ in range(3):
        case.push(signal.samples(0), restart=True, count=int(rng.integers(0, 1 << 30)))
        run(case, signal, int(rng.integers(0, 16)), busy=1.0)
    run(case, signal, 3000)
    case.pause(10)
    case.read_control()


def test_regs(case):
    case.pause(20)
    case.read_control()
    signal = Signal(case.rng)
    case.count = 100
    run(case, signal, 200)
    bad = ((mit.R_BLANK_THRESHOLD, 1), (mit.R_BLANK_THRESHOLD, 451), (mit.R_NOTCH_CTRL[0], 0x1263),
           (mit.R_NOTCH_CTRL[1], 0x1211), (mit.R_NOTCH_CTRL[0], 0x1291), (mit.R_NOTCH_CTRL[1], 0x0561),
           (mit.R_NOTCH_CTRL[0], 0x2961), (mit.R_NOTCH_Z[0], 0x40000001), (mit.R_NOTCH_Z[1], 0x2D422D42),
           (mit.R_NOTCH_DETECT[0], 0x40004000), (mit.R_NOTCH_DETECT[1], 0x90008000), (mit.R_REQUANT_CTRL, 0x1),
           (mit.R_REQUANT_AUTO, 0x08010040), (0x0C, 5), (0x1C, 5), (0x3C, 1), (0x78, 1), (0x80, 1), (0xB8, 1),
           (0xFC, 1), (0x40, 1))
    good = ((mit.R_BLANK_THRESHOLD, 2), (mit.R_BLANK_THRESHOLD, 450), (mit.R_NOTCH_CTRL[0], 0x2821),
            (mit.R_NOTCH_CTRL[1], 0x0622), (mit.R_NOTCH_Z[0], 0x40000000), (mit.R_NOTCH_Z[1], 0x2D412D41),
            (mit.R_NOTCH_Z[0], 0x0000C000), (mit.R_NOTCH_CTRL[1], 0x1281),
            (mit.R_NOTCH_DETECT[0], 0x0000FFFF), (mit.R_REQUANT_CTRL, 0xFFF1), (mit.R_REQUANT_AUTO, 0x080000FF),
            (mit.R_BLANK_CTRL, 0x03FF0F01), (mit.R_BLANK_RUN, 0xFFFFFFFF))
    for band in BANDS:
        for offset, value in bad + good:
            case.write(band, offset, value)
            case.read(band, offset if offset < 0x40 else mit.R_BLANK_THRESHOLD)
    case.read_control()
    for band in BANDS:
        for offset in (0x0C, 0x1C, 0x2C, 0x4C, 0x7C, 0xB8, 0xC0, 0xFC):
            case.read(band, offset)
    run(case, signal, 3000)


TESTS = {
    "identity": test_identity,
    "random": test_random,
    "apply_refused": test_apply_refused,
    "apply_cancel": test_apply_cancel,
    "restart_line": test_restart_line,
    "blank_threshold": test_blank_threshold,
    "coast": test_coast,
    "auto_gain": test_auto_gain,
    "k_change": test_k_change,
    "regs": test_regs,
    "edges": test_edges,
}


def test_throughput(case):
    signal = Signal(case.rng, tone_amp=5.0, noise=2.0, pulse_rate=0.002)
    case.count = 0
    run(case, signal, 300)
    apply_next(case, locked_config())
    run(case, signal, 6000, busy=1.0)
    case.handle.write("M 1\n")
    run(case, signal, 3000, busy=1.0)
    case.handle.write("M 2\n")
    run(case, signal, 12000, busy=1.0)
    case.handle.write("M 3\n")
    signal.missing_rate = 0.02
    run(case, signal, 6000, gap_rate=0.01, busy=1.0)
    case.handle.write("M 0\n")


TESTS["throughput"] = test_throughput


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--test", choices=sorted(TESTS), required=True)
    parser.add_argument("--build", choices=("l1", "l1l5"), required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    options = parser.parse_args()
    case = Case(options.build, options.seed, options.out)
    TESTS[options.test](case)
    print("mit case %s (%s, seed %d): %s" % (options.test, options.build, options.seed, case.finish()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
