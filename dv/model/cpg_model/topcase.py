"""Top-level test cases: scenario files, register scripts and the record check."""
import os

import numpy as np

from .loop import LoopChannel, LoopChannelConfig, coefficients
from .nco import BAND_L1, BAND_L5, BLOCK
from .records import MIT_SHIFT, Entry, Expected, compare, read_records
from .scenario import SatelliteSpec, Scenario, ScenarioSpec, bit_periods
from .signal import TRACK_RATE
from .topcorner import (assist_symbols, assistance_ring, check_corner, check_loop_registers, corner_spec,
                        globals_script, loop_globals)
from .tracker import TrackedChannel

CHANNELS = {"l1": 24, "l1l5": 36}
NOMINAL = 40920000
TIME_SET = dict(seconds=1234, samples=5000000, frac=0x40000000, rate=1000)
MODE_PLL = 3
SPACING = {BAND_L1: (4, 10), BAND_L5: (2, 5)}
PULL = dict(ms=60, dll_bw=40.0, settle=30)
PULL_LIMIT = 0.005


def channel_band(channel):
    return BAND_L1 if channel < 24 else BAND_L5


def make_satellite(rng, channel, cn0):
    band = channel_band(channel)
    if band == BAND_L1:
        return SatelliteSpec(channel=channel, band=band, prn=channel + 1,
                             doppler=float(rng.uniform(-4500, 4500)), rate=float(rng.uniform(-1.5, 1.5)),
                             jerk=float(rng.uniform(-0.02, 0.02)), code_phase=float(rng.uniform(0, 1023)),
                             carrier_phase=float(rng.uniform(0, 1)), cn0=cn0, code_seed=1000 + channel)
    return SatelliteSpec(channel=channel, band=band, code_length=10230, secondary_length=10,
                         doppler=float(rng.uniform(-3500, 3500)), rate=float(rng.uniform(-1.2, 1.2)),
                         jerk=float(rng.uniform(-0.02, 0.02)), code_phase=float(rng.uniform(0, 10230)),
                         carrier_phase=float(rng.uniform(0, 1)), cn0=cn0, code_seed=1000 + channel)


def zero_doppler_satellite(rng, channel, offset, cn0=40.0):
    """A static signal whose code phase is offset tracking samples past a whole chip at every tracking sample.

    An L1 tracking sample stands for band time 2m + 1/2, a quarter of an L1
    tracking sample past the band sample grid, which the code phase takes out.
    """
    band = channel_band(channel)
    if band == BAND_L1:
        return SatelliteSpec(channel=channel, band=band, prn=channel + 1, code_phase=300.0 + (offset - 0.25) / 20,
                             carrier_phase=float(rng.uniform(0, 1)), cn0=cn0, code_seed=1000 + channel)
    return SatelliteSpec(channel=channel, band=band, code_length=10230, secondary_length=10,
                         code_phase=3000.0 + offset / 4, carrier_phase=float(rng.uniform(0, 1)), cn0=cn0,
                         code_seed=1000 + channel)


def named_spec(name, build, seed=None, length_ms=None):
    """The scenarios the top-level tests use."""
    spec = corner_spec(name, build, seed, length_ms)
    if spec is not None:
        return spec
    from .topaiding import aiding_spec
    spec = aiding_spec(name, build, seed, length_ms)
    if spec is not None:
        return spec
    channels = CHANNELS[build]
    rng = np.random.default_rng(seed if seed is not None else 7)
    segments = []
    dll_bw = 1.0
    window = 0.0
    extra = {}
    if name == "track_one":
        satellites = [make_satellite(rng, 0, 40.0)]
        milliseconds = 4
    elif name == "track_all":
        satellites = [make_satellite(rng, channel, 40.0) for channel in range(channels)]
        milliseconds = 3
    elif name == "segment":
        satellites = [make_satellite(rng, 0, 40.0)]
        milliseconds = 7
        segments = [[20, 311, 0.0], [40, 517, 6.0], [61, 0, 0.0], [82, 1023, -3.0]]
    elif name == "bias":
        satellites = [make_satellite(rng, channel, 40.0) for channel in ([0, 24] if build == "l1l5" else [0])]
        milliseconds = 202
        dll_bw = 0.1
    elif name == "bias_zero":
        satellites = [zero_doppler_satellite(rng, channel, 0.3) for channel in ([0, 24] if build == "l1l5" else [0])]
        milliseconds = 202
        dll_bw = 0.1
        window = 1.0
    elif name == "bias_pull":
        # the code starts 0.1 chip off and a wide DLL pulls it in; the high C/N0
        # keeps the noise of the settled mean well under the bias we look for
        satellites = [zero_doppler_satellite(rng, channel, 0.3, cn0=70.0)
                      for channel in ([0, 24] if build == "l1l5" else [0])]
        milliseconds = PULL["ms"]
        dll_bw = PULL["dll_bw"]
        window = 1.0
        extra = dict(code_offset=0.1, settle_epochs=PULL["settle"])
    else:
        raise SystemExit(f"unknown scenario {name}")
    if length_ms:
        milliseconds = length_ms
    return ScenarioSpec(name=name, build=build, seed=int(rng.integers(1, 1 << 30)),
                        counts=40920 * milliseconds, satellites=satellites,
                        epoch_start=40920, epoch_period=40920, segments=segments, dll_bw=dll_bw,
                        window=window, **extra)


def write_scenario(name, build, folder, seed=None, length_ms=None):
    spec = named_spec(name, build, seed, length_ms)
    os.makedirs(folder, exist_ok=True)
    spec.save(os.path.join(folder, "scenario.json"))
    scenario = Scenario(spec)
    for band in scenario.bands():
        scenario.write_band_file(band, os.path.join(folder, f"band_{'l1' if band == BAND_L1 else 'l5'}.hex"))
    setup_script(spec).save(os.path.join(folder, "setup.txt"))
    print(f"scenario {name} ({build}): {len(spec.satellites)} signals, {spec.counts} counts")
    return 0


def load_codes(script, scenario):
    """C/A codes by the fill engine, other codes through the window, and the target settings."""
    for index, item in enumerate(scenario.spec.satellites):
        satellite = scenario.satellites[index]
        target = item.channel
        base = 0x3000 + 64 * target
        script.comment(f"codes of target {target}")
        script.write(0x0700, target)
        if item.prn:
            script.write(0x0710, item.prn)
            script.poll(0x0714, 0x2, 0x7, 20000)
        else:
            script.write(0x0704, 0)
            script.write(0x0708, 0)
            for first in range(0, satellite.length, 32):
                chips = satellite.code[first:first + 32]
                script.write(0x070C, sum(int(bit) << number for number, bit in enumerate(chips)))
        if satellite.secondary is not None:
            script.write(0x0704, 1)
            script.write(0x0708, 0)
            for first in range(0, len(satellite.secondary), 32):
                chips = satellite.secondary[first:first + 32]
                script.write(0x070C, sum(int(bit) << number for number, bit in enumerate(chips)))
        script.write(base + 0x00, satellite.length)
        script.write(base + 0x04, 0 if satellite.secondary is None else len(satellite.secondary))
        script.write(base + 0x08, int(satellite.boc))
        if item.k_aid is not None:
            script.write(base + 0x10, item.k_aid)
        if item.g_nom is not None:
            script.write(base + 0x14, item.g_nom)
            script.write(base + 0x18, item.g_nom >> 32)
        near, far = SPACING[item.band]
        script.write(0x7000 + 32 * target, near | (far << 8))


def setup_script(spec):
    """Settings made once before any channel starts: codes, targets and epochs."""
    script = Script()
    script.comment(f"scenario {spec.name}")
    load_codes(script, Scenario(spec))
    script.write(0x0108, spec.epoch_start)
    script.write(0x010C, spec.epoch_start >> 32)
    script.write(0x0110, spec.epoch_period)
    script.write(0x0100, 1)
    globals_script(script, spec)
    return script


def time_set_count(start_block):
    return 2 * BLOCK * start_block - 2 * BLOCK


def receiver_time(count, start_block):
    """T(count) after the set: seconds and sub-second in 2^-32 sample, or None before it."""
    change = time_set_count(start_block)
    if count < change:
        return None
    scale = 1 << 32
    total = ((TIME_SET["seconds"] * NOMINAL + TIME_SET["samples"]) * scale + TIME_SET["frac"]
             + (count - change) * (scale + TIME_SET["rate"]))
    return total // (NOMINAL * scale), total % (NOMINAL * scale)


class Script:
    """Register and memory steps for the testbench, one per line."""

    def __init__(self):
        self.lines = []

    def write(self, address, data):
        self.lines.append(f"W {address:04x} {data & 0xFFFFFFFF:08x}")

    def check(self, address, data, mask=0xFFFFFFFF):
        self.lines.append(f"R {address:04x} {data & 0xFFFFFFFF:08x} {mask:08x}")

    def poll(self, address, data, mask, cycles):
        self.lines.append(f"Q {address:04x} {data & 0xFFFFFFFF:08x} {mask:08x} {cycles}")

    def poke(self, address, beat):
        self.lines.append(f"M {address:010x} {beat:032x}")

    def comment(self, text):
        self.lines.append(f"# {text}")

    def save(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def loop_config(band, spec, item=None):
    """PLL and DLL with the scenario's integration length, no FLL, and the
    signal's data symbols as its assistance stream if it has one."""
    rate = TRACK_RATE[band]
    length = getattr(spec, "int_len", 1)
    fields = coefficients(spec.pll_bw, 0.0, spec.dll_bw, length * 1e-3, rate, 0.4)
    assist = item is not None and item.assist
    return LoopChannelConfig(int_len=length, sym_len=bit_periods(band) if assist else 20, assist_en=assist,
                             cn0_offset=7680, **fields)


def pn_seed(channel):
    return (0x2A5F3 * (channel + 1)) & 0x7FFFFF or 1


PRED_RING_BASE = 0x02_0000_0000


def prediction_ring(script, target, segments):
    """The target's prediction ring, holding the segments from entry 0."""
    base = PRED_RING_BASE + 0x10000 * target
    ring = 0x1000 + 32 * target
    script.comment(f"prediction ring of target {target}")
    for number, segment in enumerate(segments):
        word = segment.pack()
        script.poke(base + 32 * number, word & ((1 << 128) - 1))
        script.poke(base + 32 * number + 16, word >> 128)
    script.write(ring + 0x00, base)
    script.write(ring + 0x04, base >> 32)
    script.write(ring + 0x08, 16)
    script.write(ring + 0x10, len(segments))
    script.write(ring + 0x14, 1)


def start_script(folder, start_block):
    """Staging words, loop settings and START of every channel of the scenario."""
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    scenario = Scenario(spec)
    script = Script()
    start_commands(script, spec, scenario, start_block)
    script.save(os.path.join(folder, "start.txt"))
    return 0


def staging_words(state):
    """The NCO staging registers from offset 0x10 on."""
    return [state.phase, state.phase >> 32, state.phase >> 64, state.freq_p, state.freq_p >> 32,
            state.freq_o, state.freq_o >> 32, state.rate_p, state.rate_p >> 32, state.rate_o,
            state.rate_o >> 32, state.jerk, state.code_seg, state.code_dll, state.period,
            state.chip, state.frac, state.frac >> 32, state.sec_index, state.pn]


def time_set_commands(script, start_block):
    """Receiver time set at the count of start_block, checked as applied."""
    change = time_set_count(start_block)
    script.comment(f"time set at count {change}")
    script.write(0x0140, change)
    script.write(0x0144, change >> 32)
    script.write(0x0148, TIME_SET["seconds"])
    script.write(0x014C, TIME_SET["frac"])
    script.write(0x0150, TIME_SET["samples"])
    script.write(0x0154, TIME_SET["rate"])
    script.write(0x0158, 1)
    script.check(0x0104, 0x4, 0xC)


def loop_commands(script, loop_base, config, assist_en):
    """A channel's loop settings, from CTRL to the coefficient shifts."""
    script.write(loop_base + 0x00, config.int_len | (config.sym_len << 8) | (int(assist_en) << 16))
    script.write(loop_base + 0x04, config.assist_start)
    script.write(loop_base + 0x08, config.cn0_offset)
    for offset, name in zip(range(0x10, 0x2C, 4), ("pp", "pi", "pr", "ff", "fr", "dp", "di")):
        script.write(loop_base + offset, getattr(config, "k_" + name))
    script.write(loop_base + 0x2C, config.s_pp | (config.s_pi << 8) | (config.s_pr << 16))
    script.write(loop_base + 0x30, config.s_ff | (config.s_fr << 8) | (config.s_dp << 16) | (config.s_di << 24))


def start_commands(script, spec, scenario, start_block, words=None, configs=None, mode=MODE_PLL, idle=()):
    """Time set, then per channel its rings, loop settings, staging words and START.

    words gives the staged aiding word of a channel and configs its loop
    settings where they differ from loop_config(). Channels in idle get their
    settings but no START.
    """
    time_set_commands(script, start_block)
    for index, item in enumerate(spec.satellites):
        channel = item.channel
        band = item.band
        block = start_block if band == BAND_L1 else 2 * start_block
        target, schedule = scenario.start_schedule(index, block, 1, pn_seed(channel))
        state = schedule.state
        segments = scenario.segments(index, block)
        if segments:
            prediction_ring(script, channel, segments)
        loop_base = 0x6000 + 64 * channel
        config = loop_config(band, spec, item)
        if configs and channel in configs:
            config = configs[channel]
        if config.assist_en and item.assist:
            assistance_ring(script, scenario, index)
        script.comment(f"channel {channel}")
        loop_commands(script, loop_base, config, config.assist_en)

        base = 0x4000 + 128 * channel
        for number, word in enumerate(staging_words(state)):
            script.write(base + 0x10 + 4 * number, word)
        if words is not None:
            script.write(base + 0x6C, words.get(channel, 0))
        if channel in idle:
            continue
        script.write(base + 0x04, block)
        script.write(base + 0x08, mode)
        script.write(base + 0x00, 1)
        script.check(base + 0x60, 0x5, 0xFF)


def expected_records(folder, start_block, last_count, invalid_counts=()):
    """Run the model over the scenario and return the expected records by epoch."""
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    scenario = Scenario(spec)
    if os.path.exists(os.path.join(folder, "mit.json")):
        # band samples through the mitigation chain
        from .topmit import ChainedScenario, load_plan
        scenario = ChainedScenario(spec, load_plan(folder))
    tracked = []
    for index, item in enumerate(spec.satellites):
        band = item.band
        block = start_block if band == BAND_L1 else 2 * start_block
        target, schedule = scenario.start_schedule(index, block, 1, pn_seed(item.channel))
        schedule.segments = scenario.segments(index, block)
        config = loop_config(band, spec, item)
        loop = LoopChannel(item.channel, config, loop_globals(spec), MODE_PLL, 1, assist_symbols(scenario, index))
        tracked.append(TrackedChannel(item.channel, target, schedule, SPACING[band], loop))

    expected = {}
    epoch = 0
    while spec.epoch_start + epoch * spec.epoch_period < last_count:
        expected[epoch] = Expected(epoch=epoch, count=spec.epoch_start + epoch * spec.epoch_period)
        epoch += 1
    for band in scenario.bands():
        members = [channel for channel in tracked if channel.target.band == band]
        if not members:
            continue
        scale = 2 if band == BAND_L1 else 1
        first_block = min(channel.schedule.start_block for channel in members)
        last_block = (last_count // scale) // BLOCK
        epochs = scenario.epochs(band, first_block, last_block)
        for block in range(first_block, last_block):
            samples_i, samples_q = scenario.tracking_block(band, block)
            valid = scenario.block_valid(band, block)
            scale_first = scale * BLOCK * block
            for lo, hi in invalid_counts:
                if lo < scale_first + scale * BLOCK and hi >= scale_first:
                    valid = False
            for channel in members:
                channel.process(block, samples_i, samples_q, valid, epochs.get(block, ()))
        for channel in members:
            statuses = channel.loop.statuses
            for snap in channel.snapshots:
                block = snap.index >> 10
                count = spec.epoch_start + snap.epoch * spec.epoch_period
                item = expected.setdefault(snap.epoch, Expected(epoch=snap.epoch, count=count))
                item.entries[channel.channel_id] = Entry.from_snapshot(snap)
                earlier = [status for status in statuses if status.block < block]
                choices = [earlier[-1].word() if earlier else 0]
                choices += [status.word() for status in statuses if status.block == block]
                item.status_choices[channel.channel_id] = choices
    return spec, scenario, tracked, expected


def code_errors(spec, scenario, records, channels):
    """Code-phase error of every record against the truth, in chips, by channel."""
    result = {}
    for index, item in enumerate(spec.satellites):
        errors = []
        length = scenario.satellites[index].length
        for record in records:
            entry = record.entries[item.channel] if item.channel < channels else None
            if entry is None or not entry.flags & 1:
                continue
            measured = entry.period * length + entry.chip + entry.code_frac / 2 ** 32
            truth = scenario.satellites[index].chips(float(record.count))
            errors.append(((measured - truth + length / 2) % length) - length / 2)
        if errors:
            result[item.channel] = errors
    return result


def code_bias(spec, errors_by_channel):
    """Mean and spread of the code-phase error once settled.

    A scenario without its own settling length leaves out the first 20 epochs
    of a run over 40.
    """
    result = {}
    for channel, errors in errors_by_channel.items():
        if spec.settle_epochs is None:
            settled = errors[20:] if len(errors) > 40 else errors
        else:
            settled = errors[spec.settle_epochs:]
        if settled:
            result[channel] = (float(np.mean(settled)), float(np.std(settled)), len(settled))
    return result


def pull_in(errors, limit):
    """Records until the error stays under limit, or None if it never does."""
    outside = [number for number, error in enumerate(errors) if abs(error) >= limit]
    if not outside:
        return 0
    return outside[-1] + 1 if outside[-1] + 1 < len(errors) else None


def header_check(start_block, first_epoch, mitigation=None):
    """Receiver time and flags of a record's header.

    mitigation maps an epoch number to its mitigation flags (records.epoch_mitigation). Without it the
    chains are taken as at reset, where every block summary is zero.
    """

    def check(record, item):
        cases = []
        value = receiver_time(item.count, start_block)
        flags = 0 if value is None else 1
        mask = 7
        if record.epoch == first_epoch:
            flags |= 2
            mask = 3
        if (record.flags & mask) != flags:
            cases.append((record.epoch, "header flags", hex(flags), hex(record.flags)))
        mit = (mitigation or {}).get(record.epoch, 0)
        if record.flags >> MIT_SHIFT != mit:
            cases.append((record.epoch, "mitigation flags", hex(mit), hex(record.flags >> MIT_SHIFT)))
        if value is not None and (record.seconds, record.subsecond) != value:
            cases.append((record.epoch, "receiver time", f"{value[0]} s + {value[1]:#x}",
                          f"{record.seconds} s + {record.subsecond:#x}"))
        return cases

    return check


def check_records(folder, start_block, records_path, last_count, bias_limit=None, invalid_counts=(),
                  allow_missing=None, first_count=0, first_epoch=0, loop_log=None):
    """Compare the saved records with the model.

    invalid_counts are count ranges where samples may have been lost, so their
    blocks are invalid. Epochs in allow_missing (first, last) may have no
    record, and records before first_count are not checked. loop_log holds
    the loop registers the testbench read after the run.
    """
    spec, scenario, tracked, expected = expected_records(folder, start_block, last_count, invalid_counts)
    channels = CHANNELS[spec.build]
    records = [record for record in read_records(records_path, channels)
               if first_count <= record.count < last_count]
    mitigation = scenario.epoch_flags(sorted(expected)) if hasattr(scenario, "epoch_flags") else None
    cases = compare(records, list(expected.values()), channels, header_check(start_block, first_epoch, mitigation))
    wanted = sorted(epoch for epoch, item in expected.items() if item.entries)
    got = sorted(record.epoch for record in records)
    missing = [epoch for epoch in wanted if epoch not in got
               and not (allow_missing and allow_missing[0] <= epoch <= allow_missing[1])
               and expected[epoch].count >= first_count]
    for epoch in missing:
        cases.append((epoch, "record", "written", "missing"))
    errors_by_channel = code_errors(spec, scenario, records, channels)
    if spec.code_offset:
        # the settled epochs must come after the pull-in
        for channel, errors in sorted(errors_by_channel.items()):
            settled_at = pull_in(errors, PULL_LIMIT)
            print(f"check: channel {channel} code error {errors[0]:+.5f} chip at the first record, under "
                  f"{PULL_LIMIT} chip from record {settled_at} on")
            if settled_at is None or settled_at > spec.settle_epochs:
                cases.append((-1, f"channel {channel} pull-in", f"within {spec.settle_epochs} records",
                              "never" if settled_at is None else f"after {settled_at}"))
    for channel, (bias, spread, samples) in sorted(code_bias(spec, errors_by_channel).items()):
        print(f"check: channel {channel} code bias {bias:+.5f} chip, spread {spread:.5f} chip, "
              f"over {samples} epochs")
        if bias_limit is not None and abs(bias) >= bias_limit:
            cases.append((-1, f"channel {channel} code bias", f"under {bias_limit} chip", f"{bias:+.5f}"))
    cases += check_corner(spec, scenario, tracked, records)
    if loop_log:
        cases += check_loop_registers(loop_log, spec, tracked, channels)
    report = os.path.join(folder, "check.txt")
    with open(report, "w") as handle:
        handle.write(f"{len(records)} records, {len(wanted)} epochs with channels expected\n")
        for epoch, name, mine, theirs in cases:
            handle.write(f"epoch {epoch} {name}: expected {mine}, seen {theirs}\n")
    print(f"check: {len(records)} records, {len(cases)} differences (details in {report})")
    for epoch, name, mine, theirs in cases[:20]:
        print(f"  epoch {epoch} {name}: expected {mine}, seen {theirs}")
    if not records:
        print("check: no records were written")
        return 1
    return 1 if cases else 0
