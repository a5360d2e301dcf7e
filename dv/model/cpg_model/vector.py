"""Top-level vector-tracking aiding runs: scenarios, start scripts, segments and checks."""
import json
import os

import numpy as np

from .acqcase import make_case
from .loop import LoopChannel
from .nco import BAND_L1, BAND_L5, BLOCK, Schedule, Segment, signed
from .records import Expected, Entry, compare, read_records
from .scenario import Scenario, ScenarioSpec, shift_code
from .signal import TRACK_RATE, truth_state
from .topacq import SEARCHES, load_code, slot_target, slot_words, target_words
from .topcase import (CHANNELS, MODE_PLL, PRED_RING_BASE, SPACING, Script, code_errors, header_check, loop_commands,
                      loop_config, make_satellite, pn_seed, setup_script, staging_words, time_set_commands)
from .topcorner import assist_symbols, loop_globals
from .tracker import TrackedChannel

# aiding words
RECORD_ONLY = 0x8
VECTOR_WORD = 0x8 | (2 << 1) | 1

# carrier frequencies, for the receiver clock term shared by the bands
CARRIER_HZ = {BAND_L1: 1575.42e6, BAND_L5: 1176.45e6}

# the fetched segment's step from the truth, large enough to show its switch
# sample in the carrier phase of the next measurement
FETCH_STEP_HZ = 3.0

# start errors of the closed loop: one receiver clock term, and per channel a
# code offset of alternating sign
LOOP_CLOCK_HZ = 5.0
LOOP_CODE_CHIPS = 0.1
LOOP_CODE_LIMIT = 0.05
LOOP_FREQ_LIMIT = 2.0

VECTOR_CHANNELS = {"l1": [0, 1, 2, 3], "l1l5": [0, 1, 2, 3, 24, 25]}
LENGTH_MS = {"fetch_all": 8, "record_load": 14, "vector_loop": 80}

# The closed loop narrows the L5 early-late spacing from 1 chip to half a
# chip, which halves the variance of its code error. Software is told the
# slope of D, 1 - spacing / 2 in chips, for its code loop.
LOOP_SPACING = {BAND_L1: (4, 10), BAND_L5: (1, 5)}
SAMPLES_PER_CHIP = {BAND_L1: 20, BAND_L5: 4}
CN0 = {"fetch_all": 40.0, "record_load": 45.0, "vector_loop": 45.0}


def scale_of(band):
    return 2 if band == BAND_L1 else 1


def hz_to_freq(hz, band):
    return int(round(hz / TRACK_RATE[band] * 2 ** 64))


def vector_spec(kind, build, seed=None, length_ms=None):
    rng = np.random.default_rng(seed if seed is not None else 11)
    if kind == "vector_loop":
        channels = VECTOR_CHANNELS[build]
    else:
        channels = range(CHANNELS[build])
    satellites = [make_satellite(rng, channel, CN0[kind]) for channel in channels]
    milliseconds = length_ms or LENGTH_MS[kind]
    # The closed loop is judged against the truth, so its band samples come
    # from an integrating front end. Instant samples of square chips would
    # let the code settle anywhere within half a sample.
    window = 1.0 if kind == "vector_loop" else 0.0
    return ScenarioSpec(name=kind, build=build, seed=int(rng.integers(1, 1 << 30)), counts=40920 * milliseconds,
                        satellites=satellites, epoch_start=40920, epoch_period=40920, window=window)


def load_info(folder):
    with open(os.path.join(folder, "vector.json")) as handle:
        return json.load(handle)


def save_info(folder, info):
    with open(os.path.join(folder, "vector.json"), "w") as handle:
        json.dump(info, handle, indent=1)


def write_vector(kind, build, folder, seed=None, length_ms=None):
    """Scenario, band files, setup.txt and vector.json of one run."""
    spec = vector_spec(kind, build, seed, length_ms)
    os.makedirs(folder, exist_ok=True)
    spec.save(os.path.join(folder, "scenario.json"))
    scenario = Scenario(spec)
    for band in scenario.bands():
        scenario.write_band_file(band, os.path.join(folder, f"band_{'l1' if band == BAND_L1 else 'l5'}.hex"))
    setup = setup_script(spec)
    if kind == "record_load":
        search_scenario, target, _ = make_case("l1", **search_arguments())
        slot = slot_target(build)
        load_code(setup, slot, search_scenario.satellites[0], search_scenario.spec.satellites[0].prn)
        target_words(setup, slot, target, build == "l1l5")
    setup.save(os.path.join(folder, "setup.txt"))
    save_info(folder, dict(kind=kind, build=build, switches={}))
    print(f"vector {kind} ({build}): {len(spec.satellites)} signals, {spec.counts} counts")
    return 0


def search_arguments():
    return {key: value for key, value in SEARCHES["l1"].items()}


def start_state(scenario, index, block, kind):
    """Truth state at the start block, with the closed loop's start errors."""
    target = scenario.target(index)
    item = scenario.spec.satellites[index]
    state = truth_state(scenario.satellites[index], BLOCK * block, target.k_aid, target.g_nom)
    state.pn = pn_seed(item.channel)
    if kind == "vector_loop":
        number = VECTOR_CHANNELS[scenario.spec.build].index(item.channel)
        shift_code(state, target, LOOP_CODE_CHIPS if number % 2 == 0 else -LOOP_CODE_CHIPS)
        clock = LOOP_CLOCK_HZ * CARRIER_HZ[item.band] / CARRIER_HZ[BAND_L1]
        state.freq_p = signed(state.freq_p + hz_to_freq(clock, item.band), 64)
    return target, state


def empty_ring(script, target):
    base = PRED_RING_BASE + 0x10000 * target
    ring = 0x1000 + 32 * target
    script.write(ring + 0x00, base)
    script.write(ring + 0x04, base >> 32)
    script.write(ring + 0x08, 16)
    script.write(ring + 0x14, 1)


def start_vector(folder, start_block):
    """start.txt: time set, loop settings, aiding word and START of every
    channel, each with an empty prediction ring. The closed loop also gets
    loop_start.txt, the state software starts its channels from."""
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    info = load_info(folder)
    kind = info["kind"]
    scenario = Scenario(spec)
    script = Script()
    time_set_commands(script, start_block)
    starts = []
    for index, item in enumerate(spec.satellites):
        channel = item.channel
        block = start_block if item.band == BAND_L1 else 2 * start_block
        target, state = start_state(scenario, index, block, kind)
        script.comment(f"channel {channel}")
        empty_ring(script, channel)
        if kind == "vector_loop":
            near, far = LOOP_SPACING[item.band]
            script.write(0x7000 + 32 * channel, near | (far << 8))
        loop_base = 0x6000 + 64 * channel
        config = loop_config(item.band, spec, item)
        loop_commands(script, loop_base, config, False)
        base = 0x4000 + 128 * channel
        for number, word in enumerate(staging_words(state)):
            script.write(base + 0x10 + 4 * number, word)
        if kind != "fetch_all":
            script.write(base + 0x6C, VECTOR_WORD if kind == "vector_loop" else RECORD_ONLY)
        script.write(base + 0x04, block)
        script.write(base + 0x08, MODE_PLL)
        script.write(base + 0x00, 1)
        script.check(base + 0x60, 0x5, 0xFF)
        near = LOOP_SPACING[item.band][0]
        slope = 1.0 - near / SAMPLES_PER_CHIP[item.band]
        starts.append((channel, item.band, block, state.freq_p, state.rate_p, state.jerk, state.code_seg,
                       state.freq_o, slope))
    script.save(os.path.join(folder, "start.txt"))
    if kind == "vector_loop":
        with open(os.path.join(folder, "loop_start.txt"), "w") as handle:
            for row in starts:
                handle.write(" ".join(str(value) for value in row) + "\n")
    info["start_block"] = start_block
    save_info(folder, info)
    return 0


def truth_segment(scenario, index, sample, error_hz):
    """A segment switching at tracking sample from the truth there, error_hz off."""
    target = scenario.target(index)
    band = scenario.satellites[index].band
    state = truth_state(scenario.satellites[index], sample, target.k_aid, target.g_nom)
    return Segment(start=scale_of(band) * sample, freq=signed(state.freq_p + hz_to_freq(error_hz, band), 64),
                   rate=state.rate_p, jerk=state.jerk, code=state.code_seg)


def fetch_segments(folder, block_l1, block_l5):
    """segments.txt: one segment per channel in entry 0 of its ring, switching
    at the first sample three blocks of its band after the BLOCK read."""
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    scenario = Scenario(spec)
    info = load_info(folder)
    script = Script()
    for index, item in enumerate(spec.satellites):
        block = (block_l1 if item.band == BAND_L1 else block_l5) + 3
        segment = truth_segment(scenario, index, BLOCK * block, FETCH_STEP_HZ)
        word = segment.pack()
        base = PRED_RING_BASE + 0x10000 * item.channel
        script.poke(base, word & ((1 << 128) - 1))
        script.poke(base + 16, word >> 128)
        info["switches"][str(item.channel)] = BLOCK * block
    script.save(os.path.join(folder, "segments.txt"))
    save_info(folder, info)
    return 0


def search_script(folder, block):
    """search.txt: an 8 ms L1 search on slot 0 from block, writing its map."""
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    _, target, config = make_case("l1", **search_arguments())
    first = config.segments[0]
    config.start_block = block
    config.segments = [Segment(start=2 * BLOCK * block, freq=first.freq, rate=first.rate, jerk=first.jerk,
                               code=first.code)]
    slot = slot_target(spec.build)
    script = Script()
    base = PRED_RING_BASE + 0x10000 * slot
    ring = 0x1000 + 32 * slot
    word = config.segments[0].pack()
    script.poke(base, word & ((1 << 128) - 1))
    script.poke(base + 16, word >> 128)
    script.write(ring + 0x00, base)
    script.write(ring + 0x04, base >> 32)
    script.write(ring + 0x08, 16)
    script.write(ring + 0x10, 1)
    script.write(ring + 0x14, 1)
    slot_words(script, 0, config, BAND_L1, map_enable=True)
    script.save(os.path.join(folder, "search.txt"))
    print(f"search on slot 0 from L1 block {block}, {config.coherent * config.blocks} ms")
    return 0


def fetch_expected(spec, scenario, info, last_count):
    """Measurement records the model expects with every channel's fetched segment."""
    start_block = info["start_block"]
    tracked = []
    for index, item in enumerate(spec.satellites):
        block = start_block if item.band == BAND_L1 else 2 * start_block
        target, state = start_state(scenario, index, block, "fetch_all")
        schedule = Schedule(start_block=block, state=state, run=1)
        switch = info["switches"].get(str(item.channel))
        schedule.segments = [] if switch is None else [truth_segment(scenario, index, switch, FETCH_STEP_HZ)]
        loop = LoopChannel(item.channel, loop_config(item.band, spec, item), loop_globals(spec), MODE_PLL, 1,
                           assist_symbols(scenario, index))
        tracked.append(TrackedChannel(item.channel, target, schedule, SPACING[item.band], loop))
    expected = {}
    epoch = 0
    while spec.epoch_start + epoch * spec.epoch_period < last_count:
        expected[epoch] = Expected(epoch=epoch, count=spec.epoch_start + epoch * spec.epoch_period)
        epoch += 1
    for band in scenario.bands():
        members = [channel for channel in tracked if channel.target.band == band]
        scale = scale_of(band)
        first_block = min(channel.schedule.start_block for channel in members)
        last_block = (last_count // scale) // BLOCK
        epochs = scenario.epochs(band, first_block, last_block)
        for block in range(first_block, last_block):
            samples_i, samples_q = scenario.tracking_block(band, block)
            valid = scenario.block_valid(band, block)
            for channel in members:
                channel.process(block, samples_i, samples_q, valid, epochs.get(block, ()))
        for channel in members:
            statuses = channel.loop.statuses
            for snap in channel.snapshots:
                block = snap.index >> 10
                item = expected.setdefault(snap.epoch, Expected(
                    epoch=snap.epoch, count=spec.epoch_start + snap.epoch * spec.epoch_period))
                item.entries[channel.channel_id] = Entry.from_snapshot(snap)
                earlier = [status for status in statuses if status.block < block]
                choices = [earlier[-1].word() if earlier else 0]
                choices += [status.word() for status in statuses if status.block == block]
                item.status_choices[channel.channel_id] = choices
    return expected


def check_fetch(folder, spec, scenario, info, records, last_count, first_epoch):
    """Every record equal to the model's, which applies each segment on its switch sample."""
    channels = CHANNELS[spec.build]
    expected = fetch_expected(spec, scenario, info, last_count)
    cases = compare(records, list(expected.values()), channels, header_check(info["start_block"], first_epoch))
    got = {record.epoch for record in records}
    for epoch, item in sorted(expected.items()):
        if item.entries and epoch not in got:
            cases.append((epoch, "record", "written", "missing"))
    switched = [scale_of(item.band) * info["switches"][str(item.channel)] for item in spec.satellites
                if str(item.channel) in info["switches"]]
    if len(switched) != len(spec.satellites):
        cases.append((-1, "segments written", len(spec.satellites), len(switched)))
    after = [record for record in records if record.count > max(switched, default=0)]
    if not after:
        cases.append((-1, "records after the last switch", "at least one", "none"))
    print(f"check: {len(after)} records after the last switch, compared with the model")
    return cases


def truth_frequency(scenario, index, count):
    satellite = scenario.satellites[index]
    return satellite.frequency(float(count))


def check_loop(folder, spec, scenario, info, records, from_count):
    """Code and carrier-frequency errors of the vector channels against the
    truth, at every measurement epoch from from_count on."""
    channels = CHANNELS[spec.build]
    cases = []
    late = [(record.epoch, channel) for record in records for channel, entry in enumerate(record.entries)
            if entry is not None and entry.flags & 4]
    for epoch, channel in late:
        cases.append((epoch, f"channel {channel} SEG_LATE", "0", "1"))
    kept = [record for record in records if record.count >= from_count]
    code = code_errors(spec, scenario, kept, channels)
    summary = []
    for index, item in enumerate(spec.satellites):
        band = item.band
        errors_hz = []
        for record in kept:
            entry = record.entries[item.channel]
            if entry is None or not entry.flags & 1:
                continue
            measured = signed(entry.freq, 32) / 2 ** 32 * TRACK_RATE[band]
            errors_hz.append(measured - truth_frequency(scenario, index, record.count))
        chips = code.get(item.channel, [])
        if not chips or not errors_hz:
            cases.append((-1, f"channel {item.channel} valid entries", "some", "none"))
            continue
        worst_code = max(abs(value) for value in chips)
        worst_freq = max(abs(value) for value in errors_hz)
        summary.append((item.channel, worst_code, float(np.mean(chips)), float(np.std(chips)), worst_freq,
                        float(np.std(errors_hz)), len(chips)))
        if worst_code > LOOP_CODE_LIMIT:
            cases.append((-1, f"channel {item.channel} code error", f"within {LOOP_CODE_LIMIT} chip",
                          f"{worst_code:.4f}"))
        if worst_freq > LOOP_FREQ_LIMIT:
            cases.append((-1, f"channel {item.channel} frequency error", f"within {LOOP_FREQ_LIMIT} Hz",
                          f"{worst_freq:.3f}"))
    for channel, worst_code, mean_code, spread_code, worst_freq, spread_freq, count in summary:
        print(f"check: channel {channel} worst code error {worst_code:.4f} chip (mean {mean_code:+.4f}, "
              f"rms about it {spread_code:.4f}), worst frequency error {worst_freq:.3f} Hz (rms {spread_freq:.3f}) "
              f"over {count} epochs")
    return cases


def check_vector(folder, records_path, last_count, first_epoch=0, from_count=0):
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    info = load_info(folder)
    scenario = Scenario(spec)
    channels = CHANNELS[spec.build]
    records = [record for record in read_records(records_path, channels) if record.count < last_count]
    if info["kind"] == "fetch_all":
        cases = check_fetch(folder, spec, scenario, info, records, last_count, first_epoch)
    else:
        cases = check_loop(folder, spec, scenario, info, records, from_count)
    with open(os.path.join(folder, "check.txt"), "w") as handle:
        for epoch, name, mine, theirs in cases:
            handle.write(f"epoch {epoch} {name}: expected {mine}, seen {theirs}\n")
    print(f"check: {len(records)} records, {len(cases)} differences")
    for epoch, name, mine, theirs in cases[:20]:
        print(f"  epoch {epoch} {name}: expected {mine}, seen {theirs}")
    if not records:
        print("check: no records were written")
        return 1
    return 1 if cases else 0
