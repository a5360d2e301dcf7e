"""Top-level runs of the mitigation chain: interfered band samples, scripts and checks."""
import argparse
import json
import math
import os
import sys

import numpy as np

from .acq import Search, record_words
from .acqcase import make_case
from .interference import Pulses, Tone, pulse_wave, tone_wave
from .mitigation import (ADAPT, BAND_BASE, FIXED, R_APPLY, R_APPLY_STATUS, R_BLANKED, R_FORCE_BLOCK, R_FORCE_OFFSET,
                         R_GAIN, R_NOTCH_STATE_Z, R_NOTCH_ZMAG, R_OVERLOADS, R_PULSES, R_STATUS, BandConfig,
                         Chain, DELAY, NotchConfig, signed)
from .nco import BAND_L1, BAND_L5, BLOCK
from .records import epoch_mitigation, read_records
from .scenario import CHUNK, Scenario, ScenarioSpec
from .signal import NOISE_SIGMA, SAMPLE_RATE, TRACK_RATE, amplitude, quantize
from .topacq import (SEARCHES, case_scenario, load_case, load_code, prediction_ring, read_words, slot_target,
                     slot_words, target_words)
from .topcase import CHANNELS, Script, check_records, make_satellite, setup_script

NAMES = {BAND_L1: "L1", BAND_L5: "L5"}
BANDS = {"L1": BAND_L1, "L5": BAND_L5}
PLAN_FILE = "mit.json"
IRQ_MIT_OVERLOAD = 20
IRQ_MIT_NOTCH = 21

# A pending APPLY that a time break must cancel, far beyond any run
FAR_BLOCK = {"L1": 100000, "L5": 200000}

# The records of a tracked channel count as locked while the code error
# stays under this many chips and the Doppler within this many Hz of the truth
LOCK_CODE = 0.05
LOCK_HZ = 25.0
LOST_BIT = 1 << 4


def notch(mode=ADAPT, k=6, m=18, detect_on=0x8000, detect_off=0x4000):
    return NotchConfig(mode=mode, k=k, m=m, detect_on=detect_on, detect_off=detect_off)


def band_config(blank=None, notches=(), requant=None):
    config = BandConfig.reset()
    for name, value in (blank or {}).items():
        setattr(config, name, value)
    for stage, item in enumerate(notches):
        config.notch[stage] = item
    for name, value in (requant or {}).items():
        setattr(config, name, value)
    return config


BLANKER = dict(blank_en=True, pre=8, post=24, threshold=392, max_run=400, release=64)

# Band plans of the cases: the interference on each band and the chain
# configuration that the APPLY puts in force
CASES = {
    "tone": {
        "ms": 6,
        "L1": dict(tones=[dict(jn_db=10.0, frequency=0.4e6, onset=1.5e-3),
                          dict(jn_db=6.0, frequency=-2.1e6, onset=2.5e-3)],
                   config=band_config(notches=(notch(), notch(k=5, m=17)),
                                      requant=dict(req_auto=True, gain=256, target=64, min_count=512))),
        "L5": dict(tones=[dict(jn_db=10.0, frequency=-1.2e6, onset=2.0e-3)],
                   config=band_config(notches=(notch(k=5, m=16),), requant=dict(gain=512))),
        "lock_from": 90000,
    },
    "pulses": {
        "ms": 5,
        "L1": dict(pulses=dict(peak_db=30.0, width=2.0e-6, spacing=12e-6, rate=4000.0, frequency=0.3e6),
                   bursts=[dict(start=110000, length=900, peak_db=35.0, frequency=-0.8e6)],
                   config=band_config(blank=BLANKER)),
        "L5": dict(pulses=dict(peak_db=30.0, width=3.5e-6, spacing=12e-6, rate=6000.0, frequency=1.1e6),
                   bursts=[dict(start=140000, length=1200, peak_db=35.0, frequency=0.5e6)],
                   config=band_config(blank=dict(BLANKER, pre=15, post=40))),
        "lock_from": 40000,
    },
    "fe_reset": {
        "ms": 5,
        "L1": dict(tones=[dict(jn_db=10.0, frequency=0.7e6, onset=0.0)],
                   pulses=dict(peak_db=30.0, width=2.0e-6, spacing=12e-6, rate=4000.0, frequency=-0.3e6),
                   config=band_config(blank=dict(BLANKER, pre=4, post=16), notches=(notch(),),
                                      requant=dict(gain=512)),
                   cancelled=band_config(blank=dict(BLANKER, pre=4, post=16), notches=(notch(), notch()),
                                         requant=dict(gain=512)),
                   after=band_config(blank=dict(BLANKER, pre=4, post=8), notches=(notch(k=5),),
                                     requant=dict(gain=512))),
        "L5": dict(tones=[dict(jn_db=10.0, frequency=-1.7e6, onset=0.0)],
                   pulses=dict(peak_db=30.0, width=3.5e-6, spacing=12e-6, rate=6000.0, frequency=0.9e6),
                   config=band_config(blank=dict(BLANKER, pre=12, post=30), notches=(notch(k=5, m=16),)),
                   cancelled=band_config(notches=(notch(mode=FIXED),)),
                   after=band_config(blank=dict(BLANKER, pre=12, post=30), notches=(notch(k=7, m=16),),
                                     requant=dict(req_auto=True, gain=256, min_count=256))),
    },
    "search": {
        "L1": dict(tones=[dict(jn_db=20.0, frequency=1.1e6, onset=0.0)],
                   config=band_config(notches=(notch(),),
                                      requant=dict(req_auto=True, gain=1024, target=64, min_count=512))),
    },
}


def config_words(config):
    return {f"{offset:02x}": value for offset, value in config.to_registers().items()}


def words_config(words):
    return BandConfig.from_registers({int(offset, 16): value for offset, value in words.items()})


def case_plan(case, build, seed):
    """The plan written to mit.json: interference and configuration per band of the build."""
    plan = {"case": case, "seed": seed, "bands": {}}
    bands = ("L1", "L5") if build == "l1l5" else ("L1",)
    for name in bands:
        item = CASES[case].get(name)
        if item is None:
            continue
        band = {key: item.get(key, []) for key in ("tones", "bursts")}
        band["pulses"] = item.get("pulses")
        band["config"] = config_words(item["config"])
        for key in ("cancelled", "after"):
            if key in item:
                band[key] = config_words(item[key])
        plan["bands"][name] = band
    if "lock_from" in CASES[case]:
        plan["lock_from"] = CASES[case]["lock_from"]
    return plan


def load_plan(folder):
    path = os.path.join(folder, PLAN_FILE)
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return json.load(handle)


def save_plan(folder, plan):
    with open(os.path.join(folder, PLAN_FILE), "w") as handle:
        json.dump(plan, handle, indent=1)


class InterferedScenario(Scenario):
    """A scenario whose band samples also carry the plan's tones and pulses.

    The gain loop is taken as settled with every interferer on, so the
    samples are scaled by the noise power over the whole input power. Without
    interference the scale is not applied and the samples are those of the
    plain scenario.
    """

    def __init__(self, spec, plan):
        super().__init__(spec)
        self.plan = plan

    def band_plan(self, band):
        return self.plan["bands"].get(NAMES[band])

    def interference_power(self, item, counts):
        noise = 2 * NOISE_SIGMA ** 2
        power = sum(Tone(**tone).power(noise) for tone in item["tones"])
        if item["pulses"]:
            power += Pulses(**item["pulses"]).mean_power(noise)
        for burst in item["bursts"]:
            power += 10 ** (burst["peak_db"] / 10) * noise * burst["length"] / counts
        return power

    def pulse_centres(self, band, pulses):
        rng = np.random.default_rng([self.plan["seed"], band, 11])
        margin = 10 * pulses.sigma
        span = self.spec.counts + 2 * margin
        pairs = rng.poisson(pulses.rate * span / SAMPLE_RATE)
        first = np.sort(rng.uniform(-margin, self.spec.counts + margin, pairs))
        centres = np.concatenate([first, first + pulses.spacing * SAMPLE_RATE])
        phases = rng.uniform(0, 2 * np.pi, 2 * pairs)
        order = np.argsort(centres)
        return centres[order], phases[order]

    def interference(self, band, item, counts):
        """Interference in levels at counts."""
        wave = np.zeros(len(counts), dtype=np.complex128)
        rng = np.random.default_rng([self.plan["seed"], band, 12])
        for tone in item["tones"]:
            tone = Tone(**tone)
            phases = rng.uniform(0, 2 * np.pi, 2)
            wave += tone_wave(tone, counts, phases, math.sqrt(tone.power(2 * NOISE_SIGMA ** 2)))
        if item["pulses"]:
            pulses = Pulses(**item["pulses"])
            centres, phases = self.pulse_centres(band, pulses)
            wave += NOISE_SIGMA * pulse_wave(pulses, centres, phases, counts)
        for burst in item["bursts"]:
            inside = (counts >= burst["start"]) & (counts < burst["start"] + burst["length"])
            peak = NOISE_SIGMA * math.sqrt(2 * 10 ** (burst["peak_db"] / 10))
            step = 2 * np.pi * burst["frequency"] / SAMPLE_RATE
            wave[inside] += peak * np.exp(1j * step * counts[inside])
        return wave

    def band_codes(self, band):
        item = self.band_plan(band)
        if item is None or not (item["tones"] or item["pulses"] or item["bursts"]):
            return super().band_codes(band)
        if band in self._band:
            return self._band[band]
        spec = self.spec
        noise = 2 * NOISE_SIGMA ** 2
        scale = math.sqrt(noise / (noise + self.interference_power(item, spec.counts)))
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
            total += self.interference(band, item, counts)
            total *= scale
            codes_i[first:first + count] = quantize(total.real)
            codes_q[first:first + count] = quantize(total.imag)
        self._band[band] = (codes_i, codes_q)
        return codes_i, codes_q


class BandRun:
    """One band's samples through the chain, count by count, from count first.

    applies are (count, block, config): the APPLY is written once the chain
    has taken that count. With start set, the configuration is in force from
    the restart at count first, and the counts before it never enter, as
    after an fe reset whose first counts were dropped at the crossing. Index n
    of every array holds count n as it leaves the chain.
    """

    def __init__(self, band, codes_i, codes_q, present, applies=(), start=None, first=0):
        total = len(codes_i)
        chain = Chain(NAMES[band])
        if start is not None:
            chain.put_in_force(start)
        self.present = np.zeros(total, dtype=bool)
        self.blanked = np.zeros(total, dtype=bool)
        self.code_i = np.zeros(total, dtype=np.int64)
        self.code_q = np.zeros(total, dtype=np.int64)
        self.summary = np.full(total, -1, dtype=np.int64)
        self.applied = np.zeros((2, total), dtype=bool)
        self.gain = np.zeros(total, dtype=np.int64)
        self.overload = np.zeros(total, dtype=bool)
        self.state_z = np.zeros((2, total), dtype=np.int64)
        self.zmag = np.zeros((2, total), dtype=np.int64)
        self.accepted = []
        pending = sorted(applies, key=lambda item: item[0])
        for count in range(first, total):
            while pending and pending[0][0] < count:
                _, block, config = pending.pop(0)
                self.accepted.append(chain.apply(block, config))
            record = chain.push(count, bool(present[count]), int(codes_i[count]), int(codes_q[count]),
                                restart=start is not None and count == first)
            if record is not None:
                self.store(record, chain)
        for record in chain.flush():
            self.store(record, chain)
        self.chain = chain
        self.pulse_counts = np.array(chain.pulse_counts, dtype=np.int64)
        self.overload_counts = np.array(chain.overload_counts, dtype=np.int64)
        self.change_counts = np.array(chain.change_counts, dtype=np.int64)
        self.blanked_total = np.cumsum(self.blanked)

    def store(self, record, chain):
        count = record.count
        self.present[count] = record.present
        self.blanked[count] = record.blanked
        self.code_i[count] = record.code_i
        self.code_q[count] = record.code_q
        if record.summary is not None:
            self.summary[count] = record.summary
        self.applied[0, count], self.applied[1, count] = record.applied
        self.gain[count] = chain.requant.gain
        self.overload[count] = record.overload
        for stage, notch in enumerate(chain.notches):
            self.state_z[stage, count] = notch.state_z_word()
            self.zmag[stage, count] = notch.zmag_word()

    def entered(self, events, count):
        return int(np.searchsorted(events, count, side="right"))

    def counters_at(self, count, flushed=False):
        """MIT_BLANKED, MIT_PULSES and MIT_OVERLOADS once the chain has taken count, and with flushed the
        counts still in the delay line counted as they leave after a restart."""
        left = count if flushed else count - DELAY
        blanked = int(self.blanked_total[min(left, len(self.blanked_total) - 1)]) if left >= 0 else 0
        return {R_BLANKED: blanked, R_PULSES: self.entered(self.pulse_counts, count),
                R_OVERLOADS: self.entered(self.overload_counts, count)}


class ChainedScenario(InterferedScenario):
    """The scenario with each band's samples through its chain before the tracking streams are formed."""

    def __init__(self, spec, plan):
        super().__init__(spec, plan)
        self.runs = {}

    def run(self, band):
        if band in self.runs:
            return self.runs[band]
        codes_i, codes_q = self.band_codes(band)
        present = self.valid(band, 0, self.spec.counts)
        item = self.band_plan(band)
        applies = []
        start = None
        first = 0
        if item is not None:
            if self.plan.get("after_reset"):
                first = self.plan.get("restart_count", 0)
                start = words_config(item["config"])
                if "after_apply" in item:
                    count, block = item["after_apply"]
                    applies.append((count, block, words_config(item["after"])))
            elif "apply" in item:
                count, block = item["apply"]
                applies.append((count, block, words_config(item["config"])))
        self.runs[band] = BandRun(band, codes_i, codes_q, present, applies, start, first)
        return self.runs[band]

    def tracking_block(self, band, block):
        """Tracking I and Q of one block from the chain's output. A blanked count goes in as level 0 and
        still counts as present for the L1 pair."""
        run = self.run(band)
        scale = 2 if band == BAND_L1 else 1
        first = scale * BLOCK * block
        count = scale * BLOCK
        hi = min(first + count, self.spec.counts)
        present = np.zeros(count, dtype=bool)
        levels_i = np.zeros(count, dtype=np.int64)
        levels_q = np.zeros(count, dtype=np.int64)
        if hi > first:
            span = slice(first, hi)
            present[:hi - first] = run.present[span]
            used = run.present[span] & ~run.blanked[span]
            levels_i[:hi - first] = np.where(used, 2 * run.code_i[span] + 1, 0)
            levels_q[:hi - first] = np.where(used, 2 * run.code_q[span] + 1, 0)
        if band == BAND_L1:
            pair_ok = present[0::2] & present[1::2]
            sum_i = np.where(pair_ok, levels_i[0::2] + levels_i[1::2], 0)
            sum_q = np.where(pair_ok, levels_q[0::2] + levels_q[1::2], 0)
            return sum_i, sum_q
        return levels_i, levels_q

    def block_summaries(self, band):
        """Summary bits of every block that sent one, by block number."""
        run = self.run(band)
        ends = np.nonzero(run.summary >= 0)[0]
        log2 = 11 if band == BAND_L1 else 10
        return {int(count) >> log2: int(run.summary[count]) for count in ends}

    def epoch_flags(self, epochs):
        """Mitigation flags of the record header by epoch number. The trackers run from before the first
        APPLY, or from the restart, and every summary before the APPLY is zero."""
        summaries = {NAMES[band]: self.block_summaries(band) for band in self.bands()}
        counts = [self.spec.epoch_start + epoch * self.spec.epoch_period for epoch in epochs]
        return dict(zip(epochs, epoch_mitigation(counts, summaries, 0)))


# scenarios and scripts

def mit_spec(case, build, seed, milliseconds):
    rng = np.random.default_rng(seed)
    satellites = [make_satellite(rng, 0, 40.0)]
    if build == "l1l5":
        satellites.append(make_satellite(rng, 24, 40.0))
    return ScenarioSpec(name=f"mit_{case}", build=build, seed=int(rng.integers(1, 1 << 30)),
                        counts=40920 * milliseconds, satellites=satellites, epoch_start=40920, epoch_period=40920)


def apply_script(script, plan, key, blocks, status):
    """Staged words of every band of the plan, then its APPLY and the status it must answer."""
    for name, item in sorted(plan["bands"].items()):
        base = BAND_BASE[name]
        config = words_config(item[key])
        script.comment(f"{name} mitigation" + (" after the fe reset" if key == "after" else ""))
        for offset, value in sorted(config.to_registers().items()):
            script.write(base + offset, value)
        script.write(base + R_APPLY, blocks[name])
        script.check(base + R_APPLY_STATUS, status, 0xF)


def write_case(case, build, folder, seed=None):
    seed = seed if seed is not None else 401 + sorted(CASES).index(case)
    os.makedirs(folder, exist_ok=True)
    plan = case_plan(case, build, seed)
    spec = mit_spec(case, build, seed, CASES[case]["ms"])
    spec.save(os.path.join(folder, "scenario.json"))
    save_plan(folder, plan)
    scenario = InterferedScenario(spec, plan)
    for band in scenario.bands():
        scenario.write_band_file(band, os.path.join(folder, f"band_{NAMES[band].lower()}.hex"))
    setup_script(spec).save(os.path.join(folder, "setup.txt"))
    if case == "fe_reset":
        script = Script()
        apply_script(script, plan, "cancelled", FAR_BLOCK, 0x9)
        script.save(os.path.join(folder, "mit_far.txt"))
    print(f"mitigation case {case} ({build}): {len(spec.satellites)} signals, {spec.counts} counts, bands "
          + ", ".join(sorted(plan["bands"])))
    return 0


def write_apply(folder, counts, blocks, after_reset=False):
    """Staged words and APPLY of each band at the blocks the testbench chose from BLOCK, with the FE count
    read before, in mit.txt, or in mit_after.txt for the configuration that follows an fe reset."""
    plan = load_plan(folder)
    key = "after" if after_reset else "config"
    script = Script()
    for name, item in plan["bands"].items():
        item["after_apply" if after_reset else "apply"] = [counts[name], blocks[name]]
    apply_script(script, plan, key, blocks, 0x9 if after_reset else 0x1)
    script.save(os.path.join(folder, "mit_after.txt" if after_reset else "mit.txt"))
    save_plan(folder, plan)
    return 0


def write_search(build, folder, seed=None):
    """The L1 search of the top-level tests with a tone, and the chain's notch put in force."""
    case = "l1"
    scenario, target, config = make_case(case, **SEARCHES[case])
    plan = case_plan("search", build, seed if seed is not None else 431)
    spec = scenario.spec
    band = target.band
    spec.counts = 2 * BLOCK * config.start_block + 40920 * (config.coherent * config.blocks + 4)
    spec.build = build
    info = dict(case=case, build=build, counts=spec.counts, handover=False, channel=0, gap=None,
                epoch_start=spec.epoch_start, epoch_period=spec.epoch_period)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "search.json"), "w") as handle:
        json.dump(info, handle, indent=1)
    save_plan(folder, plan)
    scenario = InterferedScenario(case_scenario(info, scenario).spec, plan)
    for written in scenario.bands():
        scenario.write_band_file(written, os.path.join(folder, f"band_{NAMES[written].lower()}.hex"))
    slot = slot_target(build)
    setup = Script()
    setup.comment(f"search {case} under a tone, build {build}")
    load_code(setup, slot, scenario.satellites[0], spec.satellites[0].prn)
    target_words(setup, slot, target, build == "l1l5")
    setup.save(os.path.join(folder, "setup.txt"))
    search = Script()
    prediction_ring(search, slot, config.segments)
    slot_words(search, 0, config, band)
    search.save(os.path.join(folder, "search.txt"))
    print(f"mitigation search ({build}): block {config.start_block}, {spec.counts} counts")
    return 0


# checks

def frequency_hz(entry, band):
    return signed(entry.freq, 32) * TRACK_RATE[band] / 2 ** 32


def lock_cases(spec, scenario, records, from_count):
    """Every record from from_count on must show each channel on its signal and not LOST."""
    cases = []
    for index, item in enumerate(spec.satellites):
        satellite = scenario.satellites[index]
        worst_code = worst_hz = 0.0
        seen = 0
        for record in records:
            entry = record.entries[item.channel] if item.channel < len(record.entries) else None
            if record.count < from_count or entry is None or not entry.flags & 1:
                continue
            seen += 1
            length = satellite.length
            measured = entry.period * length + entry.chip + entry.code_frac / 2 ** 32
            error = ((measured - satellite.chips(float(record.count)) + length / 2) % length) - length / 2
            hz = frequency_hz(entry, item.band) - satellite.frequency(float(record.count))
            worst_code = max(worst_code, abs(error))
            worst_hz = max(worst_hz, abs(hz))
            if entry.lock & LOST_BIT:
                cases.append((record.epoch, f"channel {item.channel} lock", "not LOST",
                              f"lock byte {entry.lock:#04x}"))
            if abs(error) >= LOCK_CODE or abs(hz) >= LOCK_HZ:
                cases.append((record.epoch, f"channel {item.channel} lock",
                              f"within {LOCK_CODE} chip and {LOCK_HZ} Hz", f"{error:+.4f} chip, {hz:+.1f} Hz"))
        print(f"check: channel {item.channel} from count {from_count}: {seen} records, worst code error "
              f"{worst_code:.4f} chip, worst Doppler error {worst_hz:.1f} Hz")
        if not seen:
            cases.append((-1, f"channel {item.channel} lock", "records after the onset", "none"))
    return cases


def read_register_log(path):
    """Lines: reg BAND OFFSET VALUE LO HI, and irq VALUE LO HI (hex offsets and values), with the FE count
    read before the access in LO and the band port's count after it in HI."""
    registers = []
    irqs = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] == "reg":
                registers.append((words[1], int(words[2], 16), int(words[3], 16), int(words[4]), int(words[5])))
            elif words[0] == "irq":
                irqs.append((int(words[1], 16), int(words[2]), int(words[3])))
    return registers, irqs


def register_cases(scenario, plan, path, before=None, reset_count=None):
    """Registers the testbench read at the end of the run, against the model's chain for every count the
    chain can have taken by then: from 64 counts before the FE count read before the access to the band
    port's count after it. After an fe reset, before is the scenario of the old count, whose counters
    carry on up to reset_count."""
    registers, irqs = read_register_log(path)
    after_reset = before is not None
    last_read = {(name, offset): index for index, (name, offset, _, _, _) in enumerate(registers)}
    cases = []
    notes = {}
    for index, (name, offset, value, lo, hi) in enumerate(registers):
        band = BANDS[name]
        run = scenario.run(band)
        item = plan["bands"][name]
        key = "after" if after_reset and "after_apply" in item else "config"
        force = words_config(item[key]).to_registers()
        label = f"{name} register {offset:02x}"
        low = max(lo - 64, 0)
        if offset - R_FORCE_OFFSET in force and offset >= R_FORCE_OFFSET:
            wanted = [force[offset - R_FORCE_OFFSET]]
        elif offset in (R_FORCE_BLOCK, R_APPLY):
            wanted = [item["after_apply" if key == "after" else "apply"][1]]
        elif offset == R_APPLY_STATUS:
            wanted = [0x8]
        elif offset in (R_BLANKED, R_PULSES, R_OVERLOADS):
            first, last = run.counters_at(low)[offset], run.counters_at(hi)[offset]
            if after_reset:
                old = before.run(band)
                first += old.counters_at(reset_count - 64, flushed=True)[offset]
                last += old.counters_at(reset_count, flushed=True)[offset]
            notes[label] = f"{value} (model {first} to {last})"
            if not first <= value <= last:
                cases.append((-1, label, f"{first} to {last}", value))
            continue
        elif offset == R_STATUS:
            left = slice(max(low - DELAY, 0), max(hi - DELAY + 1, 1))
            wanted = sorted({int(a) | int(b) << 1 for a, b in zip(run.applied[0, left], run.applied[1, left])})
            mask = 0x3
            if not any((value & mask) == word for word in wanted):
                cases.append((-1, label, " or ".join(hex(word) for word in wanted), hex(value)))
            continue
        elif offset == R_GAIN:
            left = slice(max(low - DELAY, 0), max(hi - DELAY + 1, 1))
            wanted = sorted(set(int(gain) for gain in run.gain[left]))
        elif offset in R_NOTCH_STATE_Z + R_NOTCH_ZMAG:
            stage = 0 if offset in (R_NOTCH_STATE_Z[0], R_NOTCH_ZMAG[0]) else 1
            left = slice(max(low - DELAY, 0), max(hi - DELAY + 1, 1))
            words = run.state_z if offset in R_NOTCH_STATE_Z else run.zmag
            wanted = sorted(set(int(word) for word in words[stage, left]))
            if last_read[(name, offset)] == index and not (item["pulses"] or item["bursts"]):
                cases += zero_cases(label, offset, value, item, stage)
        else:
            continue
        if value not in wanted:
            cases.append((-1, label, " or ".join(hex(word) for word in wanted[:4]), hex(value)))
    for value, lo, hi in irqs:
        for bit, events in ((IRQ_MIT_OVERLOAD, "overload_counts"), (IRQ_MIT_NOTCH, "change_counts")):
            before = any(len(getattr(scenario.run(band), events)) and getattr(scenario.run(band), events)[0]
                         < lo - 64 for band in scenario.bands() if scenario.band_plan(band) is not None)
            ever = any(len(getattr(scenario.run(band), events)) and getattr(scenario.run(band), events)[0] < hi
                       for band in scenario.bands() if scenario.band_plan(band) is not None)
            seen = bool(value >> bit & 1)
            if (before and not seen) or (seen and not ever):
                cases.append((-1, f"IRQ_STATUS bit {bit}", int(before), int(seen)))
    for label, text in sorted(notes.items()):
        print(f"check: {label} {text}")
    return cases


def zero_cases(label, offset, value, item, stage):
    """At the end of a run stage 0's zero in use must sit near the band's strongest tone and stage 1's near
    the next, close to the unit circle (the specification's example): within the notch's width of about
    2^-K 13 MHz, because the zero wanders about the tone."""
    tones = sorted(item["tones"], key=lambda tone: -tone["jn_db"])
    config = words_config(item["config"]).notch[stage]
    if stage >= len(tones) or config.mode != ADAPT:
        return []
    if offset in R_NOTCH_ZMAG:
        magnitude = value / 2 ** 30
        print(f"check: {label} |z|^2 {magnitude:.4f}")
        return [] if magnitude >= 0.5 else [(-1, label, "|z|^2 at least 0.5", f"{magnitude:.4f}")]
    z = complex(signed(value, 16), signed(value >> 16, 16)) / 2 ** 14
    frequency = np.angle(z) / (2 * np.pi) * SAMPLE_RATE
    wanted = tones[stage]["frequency"]
    print(f"check: {label} z {z:.4f}, {frequency / 1e6:+.4f} MHz, tone {wanted / 1e6:+.4f} MHz")
    if abs(frequency - wanted) > 2.0 ** -config.k * 13e6:
        return [(-1, label, f"arg z at {wanted / 1e6:+.3f} MHz", f"{frequency / 1e6:+.4f} MHz")]
    return []


def report(folder, name, cases):
    with open(os.path.join(folder, name), "w") as handle:
        for epoch, field_name, mine, theirs in cases:
            handle.write(f"epoch {epoch} {field_name}: expected {mine}, seen {theirs}\n")
    print(f"check: {len(cases)} mitigation differences (details in {os.path.join(folder, name)})")
    for epoch, field_name, mine, theirs in cases[:20]:
        print(f"  epoch {epoch} {field_name}: expected {mine}, seen {theirs}")


def after_folder(folder, restart_count=0):
    """A folder for the timeline after the fe reset: the same scenario with the chain restarted at
    restart_count, the count of the first entry that crossed after the reset."""
    plan = load_plan(folder)
    plan["after_reset"] = True
    plan["restart_count"] = restart_count
    target = os.path.join(folder, "after")
    os.makedirs(target, exist_ok=True)
    with open(os.path.join(folder, "scenario.json")) as source:
        with open(os.path.join(target, "scenario.json"), "w") as copy_file:
            copy_file.write(source.read())
    save_plan(target, plan)
    return target


def check(folder, start_block, records_path, last_count, first_epoch, first_count=0, registers=None,
          reset_count=None, restart_count=0):
    """Records through the model path with the chain, then lock and registers. With reset_count the
    records are those of the count that an fe reset at reset_count started, and the core restarted at
    restart_count of it."""
    before = None
    if reset_count is not None:
        before = ChainedScenario(ScenarioSpec.load(os.path.join(folder, "scenario.json")), load_plan(folder))
        folder = after_folder(folder, restart_count)
    status = check_records(folder, start_block, os.path.abspath(records_path), last_count, first_count=first_count,
                           first_epoch=first_epoch)
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    plan = load_plan(folder)
    scenario = ChainedScenario(spec, plan)
    records = [record for record in read_records(records_path, CHANNELS[spec.build])
               if first_count <= record.count < last_count]
    cases = []
    if "lock_from" in plan:
        cases += lock_cases(spec, scenario, records, plan["lock_from"])
    if registers:
        cases += register_cases(scenario, plan, registers, before, reset_count)
    for band in scenario.bands():
        run = scenario.run(band)
        if scenario.band_plan(band) is not None:
            print(f"check: {NAMES[band]} chain: {int(run.blanked.sum())} blanked, {len(run.pulse_counts)} windows, "
                  f"{len(run.overload_counts)} overloads, applied state changes at counts "
                  f"{[int(count) for count in run.change_counts[:6]]}, APPLY accepted {run.accepted}")
    report(folder, "check_mit.txt", cases)
    return 1 if status or cases else 0


def check_search(folder, record_path):
    """The result record of the search under the tone, word for word, and its first peak on the satellite."""
    info, plain, target, config = load_case(folder)
    plan = load_plan(folder)
    scenario = ChainedScenario(plain.spec, plan)
    search = Search(target, config)
    count = search.samples_needed()
    blocks = -(-count // BLOCK)
    parts = [scenario.tracking_block(target.band, config.start_block + block) for block in range(blocks)]
    result = search.run(np.concatenate([part[0] for part in parts]), np.concatenate([part[1] for part in parts]))
    mine = record_words(search, result)
    seen = read_words(record_path)
    cases = []
    if len(seen) != 32:
        cases.append((-1, "record", "32 words", f"{len(seen)} words"))
        seen = (seen + [0] * 32)[:32]
    for word in range(32):
        if mine[word] != seen[word]:
            cases.append((-1, f"record word {word}", f"{mine[word]:#010x}", f"{seen[word]:#010x}"))
    power, hypothesis, bin_index, rate = result.peaks[0]
    settings = SEARCHES[info["case"]]
    spacing = 1000.0 / config.coherent / 2
    wanted_hypothesis = 2 * settings["code_offset"]
    wanted_bin = 8 + settings["freq_offset"] / spacing
    print(f"check: peak 0 hypothesis {hypothesis} bin {bin_index} rate {rate} power {power}, floor {result.floor}, "
          f"statistic {10 * np.log10(power / max(result.floor, 1)):.2f} dB")
    if abs(hypothesis - wanted_hypothesis) > 1 or abs(bin_index - wanted_bin) > 1:
        cases.append((-1, "peak 0", f"hypothesis {wanted_hypothesis:.1f} bin {wanted_bin:.1f}",
                      f"hypothesis {hypothesis} bin {bin_index}"))
    run = scenario.run(target.band)
    print(f"check: L1 chain applied state changes at counts {[int(count) for count in run.change_counts[:6]]}, "
          f"gain {int(run.gain[2 * BLOCK * config.start_block])} at the search's first count")
    first = 2 * BLOCK * config.start_block
    if not run.applied[0, first:first + count * 2].all():
        cases.append((-1, "notch 0", "applied over the search", "not applied throughout"))
    report(folder, "check_mit.txt", cases)
    return 1 if cases else 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cpg_model.topmit")
    commands = parser.add_subparsers(dest="command", required=True)

    case = commands.add_parser("case", help="write a mitigation case: scenario, band files and scripts")
    case.add_argument("--name", choices=sorted(name for name in CASES if name != "search"), required=True)
    case.add_argument("--build", choices=("l1", "l1l5"), required=True)
    case.add_argument("--out", required=True)
    case.add_argument("--seed", type=int)

    apply = commands.add_parser("apply", help="write the staged words and APPLY of each band")
    apply.add_argument("--dir", required=True)
    apply.add_argument("--l1", type=int, nargs=2, required=True, metavar=("COUNT", "BLOCK"),
                       help="FE count read before the APPLY, and its block")
    apply.add_argument("--l5", type=int, nargs=2, metavar=("COUNT", "BLOCK"))
    apply.add_argument("--after-reset", action="store_true", help="the configuration that follows the fe reset")

    search = commands.add_parser("search", help="write the L1 search under a tone")
    search.add_argument("--build", choices=("l1", "l1l5"), required=True)
    search.add_argument("--out", required=True)

    result = commands.add_parser("check", help="compare records and registers with the model and its chain")
    result.add_argument("--dir", required=True)
    result.add_argument("--block", type=int, required=True, help="L1 start block")
    result.add_argument("--records", required=True)
    result.add_argument("--last-count", type=int, required=True)
    result.add_argument("--first-epoch", type=int, default=0)
    result.add_argument("--first-count", type=int, default=0)
    result.add_argument("--registers", help="registers the testbench read at the end")
    result.add_argument("--reset-count", type=int, help="the records follow an fe reset at this count")
    result.add_argument("--restart-count", type=int, default=0,
                        help="new count of the restart entry, FE_DROPPED read after the fe reset")

    search_check = commands.add_parser("search-check", help="compare the search's record with the model")
    search_check.add_argument("--dir", required=True)
    search_check.add_argument("--record", required=True)

    arguments = parser.parse_args(argv)
    if arguments.command == "case":
        return write_case(arguments.name, arguments.build, arguments.out, arguments.seed)
    if arguments.command == "apply":
        counts = {"L1": arguments.l1[0]}
        blocks = {"L1": arguments.l1[1]}
        if arguments.l5:
            counts["L5"], blocks["L5"] = arguments.l5
        return write_apply(arguments.dir, counts, blocks, arguments.after_reset)
    if arguments.command == "search":
        return write_search(arguments.build, arguments.out)
    if arguments.command == "check":
        return check(arguments.dir, arguments.block, arguments.records, arguments.last_count, arguments.first_epoch,
                     arguments.first_count, arguments.registers, arguments.reset_count,
                     arguments.restart_count)
    if arguments.command == "search-check":
        return check_search(arguments.dir, arguments.record)
    return 2


if __name__ == "__main__":
    sys.exit(main())
