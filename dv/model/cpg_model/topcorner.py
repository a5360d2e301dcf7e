"""Assisted and corner-case scenarios of the top-level tests, and their checks."""
import dataclasses

import numpy as np

from .loop import LoopGlobals
from .nco import BAND_L1, BLOCK
from .scenario import ScenarioSpec, bit_periods

# The testbench starts its channels in L1 block 4 (count 8192), a few blocks
# after power-on. Scenarios that need a code epoch or a symbol edge in a given
# place put it far enough from that count that a block or two either way does
# not matter.
START_COUNT = 8192

# 3 Hz noise bandwidth at 20-ms updates (tracking-loop section, "Loop filters")
PLL_BW_20MS = 2.677

ASSIST_RING_BASE = 0x03_0000_0000
ASSIST_RING_SIZE = 8
ASSIST_WORDS = 4

REG_AVG_CTRL = 0x0400
REG_LOCK_CTRL = 0x0404
REG_FL_THRESH = 0x0408
REG_CL_THRESH = 0x040C
REG_BS_THRESH = 0x0410
REG_MM_CTRL = 0x0414
IRQ_ASSIST_UNDERRUN = 5
IRQ_WIPE_MISMATCH = 6

# STATUS fields that must be stable once a run has settled: ACTIVE, MODE, RUN,
# UNDERRUN and MISMATCH (bit sync may still move at the end of a run)
STATUS_MASK = 0x0300FF07


def scale_of(band):
    return 2 if band == BAND_L1 else 1


def truth_chips(item, count):
    """Truth code phase of a signal at a receiver count, for a code phase of 0."""
    return item.satellite().chips(float(count)) - item.code_phase


def place_code(item, count, chips):
    """The signal with its code phase set so that the truth reads chips at count."""
    return dataclasses.replace(item, code_phase=chips - truth_chips(dataclasses.replace(item, code_phase=0.0), count))


def integration_symbols(band, first_period, int_len):
    symbol_periods = bit_periods(band)
    return list(range(first_period // symbol_periods, (first_period + int_len - 1) // symbol_periods + 1))


def find_start(data, band, int_len, wanted, limit=200):
    """The first j for which the integrations from period 20(j + 1) on pass
    wanted, given the data bits of each of the first four."""
    for start in range(limit):
        first = 20 * (start + 1)
        groups = [[int(data[symbol]) for symbol in integration_symbols(band, first + int_len * number, int_len)]
                  for number in range(4)]
        if wanted(groups):
            return start
    raise SystemExit("no data pattern found for the scenario")


def wiped_pattern(groups):
    """The first integration holds a -1 symbol and the first four hold both signs."""
    symbols = [bit for group in groups for bit in group]
    return 1 in groups[0] and 0 in symbols


def shifted_pattern(groups):
    """With the stream one symbol ahead, the first integration is wiped right and
    the second wrong, so the detector's first check sees half a cycle."""
    return groups[0][0] == groups[1][0] and groups[1][0] != groups[2][0]


def assisted_signal(rng, channel, cn0, int_len, wanted, shift=0):
    """A signal whose code period 20j + 19 is half gone at START_COUNT, with j
    chosen so that the first integrations see the data pattern wanted."""
    from .topcase import make_satellite

    item = make_satellite(rng, channel, cn0)
    item = dataclasses.replace(item, assist=True, assist_shift=shift)
    start = find_start(item.satellite().data, item.band, int_len, wanted)
    return place_code(item, START_COUNT, (20 * start + 19.5) * item.satellite().length)


def corner_spec(name, build, seed=None, length_ms=None):
    """Scenarios of this module, or None for another name."""
    from .topcase import make_satellite

    rng = np.random.default_rng(seed if seed is not None else 11)
    l5 = build == "l1l5"
    fields = {}
    if name in ("wipe", "mismatch"):
        shift = 1 if name == "mismatch" else 0
        pattern = shifted_pattern if name == "mismatch" else wiped_pattern
        satellites = [assisted_signal(rng, 0, 30.0, 20, pattern, shift)]
        if l5:
            satellites.append(assisted_signal(rng, 24, 30.0, 20, wiped_pattern))
        milliseconds = 82 if name == "wipe" else 62
        fields = dict(int_len=20, pll_bw=PLL_BW_20MS, loop_globals=dict(lock_in=3))
        if name == "mismatch":
            fields["loop_globals"].update(mm_window=8, mm_thresh=0)
            fields["corner"] = dict(kind="mismatch", fallback=[0])
        else:
            fields["corner"] = dict(kind="wipe", integrations=4)
    elif name == "seg_code_meas":
        # A code epoch on the tracking sample of epoch 2, with a segment switch
        # there too, after the first correction has moved the offset part. The
        # L1 code fraction is left below G/4, so the snapshot borrows from the
        # chip index.
        epoch = 2
        count = 40920 * (epoch + 1)
        satellites = []
        for channel in ([0, 24] if l5 else [0]):
            item = make_satellite(rng, channel, 40.0)
            length = item.satellite().length
            if item.band == BAND_L1:
                satellites.append(place_code(item, count + 0.5, 80 * length + 0.01))
            else:
                satellites.append(place_code(item, count, 80 * length + 0.125))
        milliseconds = 5
        fields = dict(segment_counts=[[count, 4.0]], corner=dict(kind="seg_code_meas", epoch=epoch))
    elif name == "track_short":
        # the first code epoch soon after the START, so that one full dump and
        # its correction come before the only epoch, at count 61380
        item = make_satellite(rng, 0, 40.0)
        satellites = [place_code(item, 16000, 100 * item.satellite().length + 0.01)]
        milliseconds = 2
        fields = dict(epoch_start=61380, corner=dict(kind="loop_before_record"))
    else:
        return None
    if length_ms:
        milliseconds = length_ms
    return ScenarioSpec(name=name, build=build, seed=int(rng.integers(1, 1 << 30)), counts=40920 * milliseconds,
                        satellites=satellites, **fields)


def loop_globals(spec):
    return LoopGlobals(**spec.loop_globals)


def globals_script(script, spec):
    """Lock and mismatch settings that a scenario changes from their reset values."""
    if not spec.loop_globals:
        return
    values = loop_globals(spec)
    script.comment("loop settings")
    script.write(REG_LOCK_CTRL, values.pl_ratio | (values.lock_in << 8) | (values.lock_out << 16))
    script.write(REG_MM_CTRL, values.mm_window | (values.mm_thresh << 8))
    # the others only where the scenario changes them, so that other setups keep their timing
    defaults = LoopGlobals()
    averages = ("cn0_avg", "amp_avg", "lock_avg")
    if any(getattr(values, name) != getattr(defaults, name) for name in averages):
        script.write(REG_AVG_CTRL, values.cn0_avg | (values.amp_avg << 4) | (values.lock_avg << 8))
    for address, name in ((REG_FL_THRESH, "fl_thresh"), (REG_CL_THRESH, "cl_thresh"), (REG_BS_THRESH, "bs_thresh")):
        if getattr(values, name) != getattr(defaults, name):
            script.write(address, getattr(values, name))


def assistance_ring(script, scenario, index):
    """Fill the channel's assistance ring from word 0 and enable it."""
    channel = scenario.spec.satellites[index].channel
    base = ASSIST_RING_BASE + 0x1000 * channel
    ring = 0x1000 + 32 * (64 + channel)
    script.comment(f"assistance ring of channel {channel}")
    for number, word in enumerate(scenario.assist_words(index, ASSIST_WORDS)):
        script.poke(base + 16 * number, word)
    script.write(ring + 0x00, base)
    script.write(ring + 0x04, base >> 32)
    script.write(ring + 0x08, ASSIST_RING_SIZE)
    script.write(ring + 0x10, ASSIST_WORDS)
    script.write(ring + 0x14, 1)


def assist_symbols(scenario, index):
    if not scenario.spec.satellites[index].assist:
        return None
    return scenario.assist_symbols(index, 128 * ASSIST_WORDS)


def fallback_status(channel):
    """The loop status that put a channel into wipe fallback, or None."""
    for status in channel.loop.statuses:
        if status.mismatch:
            return status
    return None


def check_corner(spec, scenario, tracked, records):
    """Cases where the model run does not hold the scenario's corner."""
    corner = spec.corner
    kind = corner.get("kind")
    cases = []
    if kind == "seg_code_meas":
        count = spec.epoch_start + corner["epoch"] * spec.epoch_period
        for channel in tracked:
            sample = count // scale_of(channel.target.band)
            dumps = [dump.index for dump in channel.dumps]
            switches = [segment.start // scale_of(channel.target.band) for segment in channel.schedule.segments]
            snaps = [snap.index for snap in channel.snapshots if snap.epoch == corner["epoch"]]
            held = sample in dumps and sample in switches and snaps == [sample]
            print(f"check: channel {channel.channel_id} code epoch, segment switch and epoch {corner['epoch']} "
                  f"{'all' if held else 'not all'} on sample {sample}")
            if not held:
                cases.append((corner["epoch"], f"channel {channel.channel_id} corner", f"all on sample {sample}",
                              f"dumps {dumps[:4]}, switches {switches}, snapshots {snaps}"))
    if kind == "wipe":
        for channel in tracked:
            statuses = channel.loop.statuses
            wiped = [status for status in statuses if not status.costas]
            symbols = set()
            for status in wiped:
                first = status.period - channel.loop.config.length + 1
                for symbol in integration_symbols(channel.target.band, first, channel.loop.config.length):
                    symbols.add(channel.loop.symbols[symbol])
            locked = bool(statuses) and statuses[-1].phase_lock
            print(f"check: channel {channel.channel_id} {len(wiped)} wiped integrations of {len(statuses)}, "
                  f"symbol signs {sorted(symbols)}, phase lock {int(locked)}")
            if len(wiped) < corner["integrations"] or symbols != {0, 1} or not locked \
                    or any(status.mismatch for status in statuses):
                cases.append((-1, f"channel {channel.channel_id} wiped tracking",
                              f"{corner['integrations']} wiped integrations with both signs, locked",
                              f"{len(wiped)}, signs {sorted(symbols)}, lock {int(locked)}"))
    if kind == "mismatch":
        for channel in tracked:
            status = fallback_status(channel)
            later = [item for item in channel.loop.statuses if status and item.period > status.period]
            expected = channel.channel_id in corner["fallback"]
            print(f"check: channel {channel.channel_id} wipe fallback "
                  f"{'at period ' + str(status.period) if status else 'never'}, "
                  f"{sum(item.costas for item in later)} Costas integrations after it")
            if expected != (status is not None) or (expected and not any(item.costas for item in later)):
                cases.append((-1, f"channel {channel.channel_id} wipe fallback",
                              "then Costas" if expected else "none", "none" if status is None else "no Costas after it"))
    if kind == "loop_before_record":
        first = min(record.epoch for record in records) if records else None
        for channel in tracked:
            if first is None:
                break
            sample = (spec.epoch_start + first * spec.epoch_period) // scale_of(channel.target.band)
            applied = [correction for correction in channel.loop.corrections if correction.block <= sample // BLOCK]
            print(f"check: channel {channel.channel_id} {len(applied)} loop corrections applied before epoch {first}")
            if not applied:
                cases.append((first, f"channel {channel.channel_id} loop", "a correction before the record",
                              "none"))
    return cases


def read_loop_log(path):
    values = {"status": {}, "counter": {}}
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if words[0] in ("status", "counter"):
                values[words[0]][int(words[1]) if words[0] == "status" else words[1]] = int(words[2], 16)
            else:
                values[words[0]] = int(words[1], 16) if words[0] == "irq_status" else int(words[1])
    return values


def check_loop_registers(path, spec, tracked, channels):
    """Loop STATUS, counters and the WIPE_MISMATCH interrupt against the model.

    The testbench writes loop.log after the run: ``status CH VALUE``,
    ``counter NAME VALUE``, ``irq_status VALUE`` and ``irq_rise COUNT`` (-1 when
    the pin never rose with only WIPE_MISMATCH enabled).
    """
    seen = read_loop_log(path)
    cases = []
    by_channel = {channel.channel_id: channel for channel in tracked}
    fallbacks = []
    for number in range(channels):
        channel = by_channel.get(number)
        expected = 0
        if channel is not None:
            status = fallback_status(channel)
            if status is not None:
                fallbacks.append((channel, status))
            expected = 1 | (channel.loop.mode << 1) | (channel.loop.run << 8) | (int(status is not None) << 25)
        value = seen["status"].get(number)
        if value is None or (value & STATUS_MASK) != expected:
            cases.append((-1, f"channel {number} loop STATUS", f"{expected:#010x} under {STATUS_MASK:#010x}",
                          "missing" if value is None else f"{value:#010x}"))
    for name, expected in (("MISMATCHES", len(fallbacks)), ("UNDERRUNS", 0), ("FETCH_ERRORS", 0)):
        if seen["counter"].get(name) != expected:
            cases.append((-1, name, expected, seen["counter"].get(name)))
    mask = (1 << IRQ_WIPE_MISMATCH) | (1 << IRQ_ASSIST_UNDERRUN)
    irq_expected = (1 << IRQ_WIPE_MISMATCH) if fallbacks else 0
    if seen.get("irq_status", -1) & mask != irq_expected:
        cases.append((-1, "IRQ_STATUS", f"{irq_expected:#x} under {mask:#x}", f"{seen.get('irq_status', -1):#x}"))

    # The pulse comes with the integration's status, after its last dump and
    # before the correction it writes is due two blocks later.
    rise = seen.get("irq_rise", -1)
    if fallbacks:
        windows = []
        for channel, status in fallbacks:
            scale = scale_of(channel.target.band)
            windows.append((scale * BLOCK * status.block, scale * BLOCK * (status.block + 3)))
        low = min(window[0] for window in windows)
        high = min(window[1] for window in windows)
        print(f"check: WIPE_MISMATCH interrupt at count {rise}, expected in {low} to {high}")
        if not low <= rise < high:
            cases.append((-1, "WIPE_MISMATCH interrupt", f"count {low} to {high}", rise))
    elif rise != -1:
        cases.append((-1, "WIPE_MISMATCH interrupt", "none", f"count {rise}"))
    return cases
