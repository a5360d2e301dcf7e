"""Top-level search and handover runs: scenario, register scripts and checks."""
import copy
import json
import os

import numpy as np

from .acq import DECIMATION, FloatDetector, Search, record_words
from .acqcase import make_case
from .loop import MODE_FLL, LoopChannel, LoopGlobals, coefficients
from .nco import BAND_L1, BAND_L5, BLOCK, ONE_CHIP, Channel, NcoState, Schedule, Segment, code_rate, signed, wrap
from .records import Expected, Entry, compare, read_records
from .scenario import CHUNK, Scenario
from .signal import NOISE_SIGMA, TRACK_RATE, amplitude, quantize
from .topcase import CHANNELS, SPACING, Script, header_check, loop_config, prediction_ring
from .tracker import TrackedChannel

SEARCHES = {
    "l1": dict(band=BAND_L1, code_seed=1, prn=9, doppler=1234.0, rate=0.8, cn0=40.0, code_offset=37.25,
               freq_offset=150.0, rate_step_hz=0.5, coh_log2=3, noncoh=0, fe_shift=8, mf_shift=0),
    "l5": dict(band=BAND_L5, code_seed=3, prn=0, doppler=845.0, rate=0.3, cn0=45.0, code_offset=60.0,
               freq_offset=40.0, rate_step_hz=0.4, coh_log2=3, noncoh=0, fe_shift=7, mf_shift=3,
               secondary_length=10),
}
HANDOVER_CHANNEL = {"l1": 0, "l5": 24}
HANDOVER_RUN_MS = 8
FLL_BW = 10.0

# A gap starts on a whole L1 block GAP_MARGIN_MS after the search's last
# sample. The band files go on for AFTER_GAP_MS and the tracked run after it,
# which covers the testbench's wait before the command and the handover.
L1_BLOCK_COUNTS = 2 * BLOCK
GAP_MARGIN_MS = 1
AFTER_GAP_MS = 16

# Two searches at once in the L1/L5 build: L5 on slot 0 and L1 on slot 1, both
# starting at their band's block 40, so they overlap in 7 of their 8 ms
PAIR = (("l5", 0), ("l1", 1))

# One far segment keeps the queue from running dry, so the engine never waits
# and the handover ends with code NONE.
FAR_BLOCKS = 1 << 20


def slot_target(build, slot=0):
    return CHANNELS[build] + slot


class GapScenario(Scenario):
    """A scenario without band samples over the counts of a gap, which the band
    driver fills with random samples of its own. The counts after the gap take
    their noise from a generator of their own, so a gap of seconds costs nothing."""

    def __init__(self, spec, gap):
        super().__init__(spec)
        self.gap = gap

    def pieces(self):
        first, last = self.gap
        return [(0, first, 0), (last, self.spec.counts, 1)]

    def band_codes(self, band):
        if band in self._band:
            return self._band[band]
        spec = self.spec
        members = [sat for sat in self.satellites if sat.band == band]
        parts_i = []
        parts_q = []
        for lo, hi, stream in self.pieces():
            rng = np.random.default_rng([spec.seed, band, stream])
            codes_i = np.empty(hi - lo, dtype=np.int8)
            codes_q = np.empty(hi - lo, dtype=np.int8)
            for first in range(lo, hi, CHUNK):
                count = min(CHUNK, hi - first)
                counts = first + np.arange(count, dtype=np.int64)
                total = rng.normal(0.0, NOISE_SIGMA, count) + 1j * rng.normal(0.0, NOISE_SIGMA, count)
                for sat in members:
                    signal = sat.windowed_baseband(counts, spec.window) if spec.window else sat.baseband(counts)
                    total += amplitude(sat.cn0) * signal
                codes_i[first - lo:first - lo + count] = quantize(total.real)
                codes_q[first - lo:first - lo + count] = quantize(total.imag)
            parts_i.append((lo, codes_i))
            parts_q.append((lo, codes_q))
        self._band[band] = (GapCodes(parts_i), GapCodes(parts_q))
        return self._band[band]

    def write_band_file(self, band, path):
        """The lines of every count outside the gap, in count order."""
        codes_i, codes_q = self.band_codes(band)
        with open(path, "w") as handle:
            for (lo, part_i), (_, part_q) in zip(codes_i.parts, codes_q.parts):
                valid = self.valid(band, lo, len(part_i))
                words = ((valid.astype(np.int64) << 8) | ((part_i.astype(np.int64) & 15) << 4)
                         | (part_q.astype(np.int64) & 15))
                for first in range(0, len(words), CHUNK):
                    handle.write("\n".join(format(int(word), "03x") for word in words[first:first + CHUNK]))
                    handle.write("\n")


class GapCodes:
    """Band codes by count, held only outside the gap."""

    def __init__(self, parts):
        self.parts = parts

    def __getitem__(self, index):
        lo, hi = index.start, index.stop
        for first, values in self.parts:
            if first <= lo and hi <= first + len(values):
                return values[lo - first:hi - first]
        raise ValueError(f"counts {lo} to {hi} lie in the gap, whose samples the testbench draws")


def round_up(value, step):
    return -(-value // step) * step


def case_scenario(info, scenario):
    """The scenario of a written search, with the gap of a late handover."""
    spec = scenario.spec
    spec.counts = info["counts"]
    spec.epoch_start = info["epoch_start"]
    spec.epoch_period = info["epoch_period"]
    if info.get("gap"):
        return GapScenario(spec, tuple(info["gap"]))
    return scenario


def load_case(folder, slot=None):
    with open(os.path.join(folder, "search.json")) as handle:
        info = json.load(handle)
    if slot is not None and "searches" in info:
        item = next(entry for entry in info["searches"] if entry["slot"] == slot)
        info = dict(info, **item)
    scenario, target, config = make_case(info["case"], **SEARCHES[info["case"]])
    return info, case_scenario(info, scenario), target, config


def target_words(script, number, target, write_band):
    base = 0x3000 + 64 * number
    script.comment(f"target {number}")
    script.write(base + 0x00, target.length)
    script.write(base + 0x04, target.sec_length)
    script.write(base + 0x08, int(target.boc))
    if write_band:
        script.write(base + 0x0C, target.band)
    script.write(base + 0x10, target.k_aid)
    script.write(base + 0x14, target.g_nom)
    script.write(base + 0x18, target.g_nom >> 32)


def load_code(script, number, satellite, prn):
    script.comment(f"codes of target {number}")
    script.write(0x0700, number)
    if prn:
        script.write(0x0710, prn)
        script.poll(0x0714, 0x2, 0x7, 20000)
        return
    for select, chips_all in ((0, satellite.code), (1, satellite.secondary)):
        if chips_all is None:
            continue
        script.write(0x0704, select)
        script.write(0x0708, 0)
        for first in range(0, len(chips_all), 32):
            chips = chips_all[first:first + 32]
            script.write(0x070C, sum(int(bit) << position for position, bit in enumerate(chips)))


def channel_segments(config, band):
    scale = 2 if band == BAND_L1 else 1
    first = config.segments[0]
    far = Segment(start=first.start + scale * BLOCK * FAR_BLOCKS, freq=first.freq, rate=first.rate,
                  jerk=first.jerk, code=first.code)
    return [first, far]


def slot_words(script, slot, config, band, map_enable=False):
    """The slot's registers, then START."""
    base = 0x0800 + 0x40 * slot
    script.comment(f"slot {slot}")
    script.write(base + 0x08, band | (int(map_enable) << 2) | (config.coh_log2 << 4) | (config.noncoh << 8)
                 | (config.mf_shift << 16) | (config.fe_shift << 24))
    script.write(base + 0x0C, config.start_block)
    script.write(base + 0x10, config.bin_spacing)
    script.write(base + 0x14, config.rate_step)
    script.write(base + 0x18, config.freq_o)
    script.write(base + 0x1C, config.freq_o >> 32)
    script.write(base + 0x20, config.rate_o)
    script.write(base + 0x24, config.rate_o >> 32)
    script.write(base + 0x28, config.frac)
    script.write(base + 0x2C, ((config.frac >> 32) & 0xFF) | (config.chip << 16))
    script.write(base + 0x30, config.period)
    script.write(base + 0x34, config.sec_index | (config.sym_len << 16) | (config.sym_phase << 24))
    script.write(base + 0x00, 1)
    script.check(base + 0x04, 0x0, 0x100)


def search_end(config, band):
    """Count of the last band sample a search takes, plus one."""
    scale = 2 if band == BAND_L1 else 1
    return scale * BLOCK * config.start_block + 40920 * config.coherent * config.blocks


def write_search(case, build, folder, handover, gap_ms=0):
    """Scenario, band files, setup.txt and search.txt of one search on slot 0.

    With a gap, the band files leave out the counts from shortly after the
    search to gap_ms later, and gap.txt gives the testbench that range.
    """
    scenario, target, config = make_case(case, **SEARCHES[case])
    start_block = config.start_block
    band = target.band
    scale = 2 if band == BAND_L1 else 1
    milliseconds = config.coherent * config.blocks
    extra = 4 + (HANDOVER_RUN_MS + 4 if handover else 0)
    counts = scale * BLOCK * start_block + 40920 * (milliseconds + extra)
    gap = None
    if gap_ms:
        first = round_up(search_end(config, band) + 40920 * GAP_MARGIN_MS, L1_BLOCK_COUNTS)
        last = first + round_up(int(round(40920 * gap_ms)), L1_BLOCK_COUNTS)
        gap = (first, last)
        counts = last + 40920 * (AFTER_GAP_MS + HANDOVER_RUN_MS)
    spec = scenario.spec
    spec.counts = counts
    spec.build = build
    channel = HANDOVER_CHANNEL[case]
    os.makedirs(folder, exist_ok=True)
    info = dict(case=case, build=build, counts=counts, handover=handover, channel=channel, gap=gap,
                epoch_start=spec.epoch_start, epoch_period=spec.epoch_period)
    with open(os.path.join(folder, "search.json"), "w") as handle:
        json.dump(info, handle, indent=1)
    scenario = case_scenario(info, scenario)
    for written in scenario.bands() if build == "l1l5" else (BAND_L1,):
        scenario.write_band_file(written, os.path.join(folder, f"band_{'l1' if written == BAND_L1 else 'l5'}.hex"))
    if gap:
        with open(os.path.join(folder, "gap.txt"), "w") as handle:
            handle.write(f"{gap[0]} {gap[1]}\n")

    slot = slot_target(build)
    satellite = scenario.satellites[0]
    prn = spec.satellites[0].prn
    setup = Script()
    setup.comment(f"search {case}, build {build}")
    load_code(setup, slot, satellite, prn)
    target_words(setup, slot, target, build == "l1l5")
    if handover:
        load_code(setup, channel, satellite, prn)
        target_words(setup, channel, target, False)
        near, far = SPACING[band]
        setup.write(0x7000 + 32 * channel, near | (far << 8))
        loop_words(setup, channel, loop_settings(band, spec))
        setup.comment("stay in PULL_IN for the whole run")
        setup.write(0x0C60, 0x0804FF)
        setup.write(0x0108, spec.epoch_start)
        setup.write(0x010C, spec.epoch_start >> 32)
        setup.write(0x0110, spec.epoch_period)
        setup.write(0x0100, 1)
    setup.save(os.path.join(folder, "setup.txt"))

    search = Script()
    prediction_ring(search, slot, config.segments)
    if handover:
        prediction_ring(search, channel, channel_segments(config, band))
    slot_words(search, 0, config, band)
    search.save(os.path.join(folder, "search.txt"))
    print(f"search {case} ({build}): block {start_block}, {milliseconds} ms, {counts} counts"
          + (f", no band samples from count {gap[0]} to {gap[1]}" if gap else ""))
    return 0


def write_search_pair(folder):
    """An L5 search on slot 0 and an L1 search on slot 1 of the L1/L5 build, at
    once, each writing its map to its own map ring."""
    build = "l1l5"
    cases = []
    for case, slot in PAIR:
        scenario, target, config = make_case(case, **SEARCHES[case])
        cases.append((case, slot, scenario, target, config))
    counts = max(search_end(config, target.band) for _, _, _, target, config in cases) + 40920 * 4
    ends = sorted(search_end(config, target.band) for _, _, _, target, config in cases)
    searches = []
    for case, slot, scenario, target, config in cases:
        # records are numbered in the order the searches end, which lie 1 ms apart
        end = search_end(config, target.band)
        searches.append(dict(case=case, slot=slot, end=end, number=ends.index(end)))
    info = dict(build=build, counts=counts, searches=searches, epoch_start=cases[0][2].spec.epoch_start,
                epoch_period=cases[0][2].spec.epoch_period)
    os.makedirs(folder, exist_ok=True)
    with open(os.path.join(folder, "search.json"), "w") as handle:
        json.dump(info, handle, indent=1)

    setup = Script()
    search = Script()
    setup.comment("an L5 search on slot 0 and an L1 search on slot 1")
    for case, slot, scenario, target, config in cases:
        scenario.spec.counts = counts
        band = target.band
        scenario.write_band_file(band, os.path.join(folder, f"band_{'l1' if band == BAND_L1 else 'l5'}.hex"))
        number = slot_target(build, slot)
        load_code(setup, number, scenario.satellites[0], scenario.spec.satellites[0].prn)
        target_words(setup, number, target, slot == 0)
        prediction_ring(search, number, config.segments)
    for case, slot, scenario, target, config in cases:
        slot_words(search, slot, config, target.band, map_enable=True)
    setup.save(os.path.join(folder, "setup.txt"))
    search.save(os.path.join(folder, "search.txt"))
    for item in searches:
        print(f"search {item['case']} on slot {item['slot']}: samples end at count {item['end']}, "
              f"result number {item['number']}")
    return 0


def loop_settings(band, spec):
    config = loop_config(band, spec)
    fields = coefficients(spec.pll_bw, FLL_BW, spec.dll_bw, 1e-3, TRACK_RATE[band], 0.4)
    for name, value in fields.items():
        setattr(config, name, value)
    return config


def loop_words(script, channel, config):
    base = 0x6000 + 64 * channel
    script.comment(f"loop of channel {channel}")
    script.write(base + 0x00, config.int_len | (config.sym_len << 8))
    script.write(base + 0x04, 0)
    script.write(base + 0x08, config.cn0_offset)
    for offset, name in zip(range(0x10, 0x2C, 4), ("pp", "pi", "pr", "ff", "fr", "dp", "di")):
        script.write(base + offset, getattr(config, "k_" + name))
    script.write(base + 0x2C, config.s_pp | (config.s_pi << 8) | (config.s_pr << 16))
    script.write(base + 0x30, config.s_ff | (config.s_fr << 8) | (config.s_dp << 16) | (config.s_di << 24))


def read_words(path):
    with open(path) as handle:
        return [int(line, 16) for line in handle if line.strip()]


def expected_search(scenario, target, config):
    search = Search(target, config)
    count = search.samples_needed()
    blocks = -(-count // BLOCK)
    parts = [scenario.tracking_block(target.band, config.start_block + block) for block in range(blocks)]
    samples_i = np.concatenate([part[0] for part in parts])
    samples_q = np.concatenate([part[1] for part in parts])
    result = search.run(samples_i, samples_q)
    statistic_float = FloatDetector(Search(target, config)).run(samples_i, samples_q)
    return search, result, statistic_float


RECORD_NAMES = {0: "header", 1: "start block", 2: "settings", 3: "noise floor", 4: "bin spacing",
                5: "rate step", 6: "saturations"}


def record_cases(mine, seen):
    """Differences between the model's result record and the one read back, word by word,
    and the record read back filled up to 32 words."""
    cases = []
    if len(seen) != 32:
        cases.append(("record", "32 words", f"{len(seen)} words"))
        seen = (seen + [0] * 32)[:32]
    for word in range(32):
        if mine[word] == seen[word]:
            continue
        name = RECORD_NAMES.get(word, f"word {word}")
        if 20 <= word < 28:
            name = f"peak {word - 20} power"
        elif word >= 28:
            name = f"peaks {2 * (word - 28)} and {2 * (word - 28) + 1} index"
        cases.append((name, f"{mine[word]:#010x}", f"{seen[word]:#010x}"))
    return cases, seen


def check_search(folder, record_path, number, slot=0, map_path=None):
    """Compare the record read from the result ring, and the map if given, with the
    model word by word. A search of a pair takes its result number from the model."""
    info, scenario, target, config = load_case(folder, slot)
    if "number" in info:
        number = info["number"]
    search, result, statistic_float = expected_search(scenario, target, config)
    mine = record_words(search, result, number=number, slot=slot, map_written=map_path is not None)
    seen = read_words(record_path)
    cases, seen = record_cases(mine, seen)
    if map_path is not None:
        cases += compare_map(result.cells, read_words(map_path))
    power, hypothesis, bin_index, rate = result.peaks[0]
    print(f"check: peak 0 hypothesis {hypothesis} bin {bin_index} rate {rate} power {power}, floor {result.floor}")
    floor = seen[3]
    if floor == 0 or seen[20] == 0:
        cases.append(("statistic", "a peak over a floor", f"peak {seen[20]} floor {floor}"))
    else:
        difference = 10 * np.log10(seen[20] / floor / statistic_float)
        print(f"check: statistic {10 * np.log10(seen[20] / floor):.2f} dB, "
              f"{difference:+.2f} dB from floating point")
        if abs(difference) > 1.0:
            cases.append(("statistic", "within 1.0 dB of floating point", f"{difference:+.2f} dB"))
    for name, expected, got in cases:
        print(f"  {name}: expected {expected}, seen {got}")
    print(f"check: {len(cases)} differences")
    return 1 if cases else 0


def compare_map(cells, beats):
    """Map beats against the model's cells, four cells a beat (cell h + i in bits
    32i + 31 to 32i), the first ten differences as cases."""
    cells = [int(value) for value in cells.reshape(-1)]
    wanted = len(cells) // 4
    if len(beats) != wanted:
        return [("map", f"{wanted} beats", f"{len(beats)} beats")]
    cases = []
    differ = 0
    for beat, value in enumerate(beats):
        for lane in range(4):
            seen = (value >> (32 * lane)) & 0xFFFFFFFF
            mine = cells[4 * beat + lane]
            if seen != mine:
                differ += 1
                if len(cases) < 10:
                    rate, rest = divmod(4 * beat + lane, 16 * 512)
                    bin_index, hypothesis = divmod(rest, 512)
                    cases.append((f"map cell h {hypothesis} bin {bin_index} rate {rate}", mine, seen))
    print(f"check: map of {wanted} beats, {differ} cells differ")
    return cases


def seed_state(record, peak_field, target, segments):
    """Channel state at S for a peak, as the handover engine builds it."""
    words = read_words(record) if isinstance(record, str) else record
    band = (words[0] >> 21) & 1
    hypothesis = peak_field & 0x1FF
    bin_index = (peak_field >> 9) & 15
    rate = (peak_field >> 13) & 3
    bin_spacing = words[4]
    rate_step = signed(words[5], 32)

    def pair(position, width=64):
        return signed(words[position] | (words[position + 1] << 32), width)

    state = NcoState(phase=0, freq_p=pair(11), freq_o=pair(7), rate_p=pair(13), rate_o=pair(9),
                     jerk=signed(words[15], 32), code_seg=signed(words[16], 32), code_dll=0,
                     period=words[19], chip=(words[18] >> 8) & 0x3FFF,
                     frac=words[17] | ((words[18] & 0xFF) << 32), sec_index=(words[2] >> 16) & 0x7FF, pn=0)
    g_rate = code_rate(state, target)
    position = state.chip * ONE_CHIP + state.frac - hypothesis * DECIMATION[band] * g_rate
    if position < 0:
        position += target.length * ONE_CHIP
        state.period = wrap(state.period - 1, 32)
        state.sec_index = (state.sec_index - 1) % target.sec_length if target.sec_length else 0
    state.chip, state.frac = position >> 40, position & (ONE_CHIP - 1)
    state.freq_o = signed(state.freq_o + (((bin_index - 8) * bin_spacing) << 16), 64)
    state.rate_o = signed(state.rate_o + (rate - 2) * rate_step, 64)

    # heads that switch at or before S are applied at S
    first = BLOCK * words[1]
    scale = 2 if band == BAND_L1 else 1
    rest = []
    for segment in segments:
        if segment.start // scale <= first:
            state.freq_p = signed(segment.freq, 64)
            state.rate_p = signed(segment.rate, 64)
            state.jerk = signed(segment.jerk, 32)
            state.code_seg = signed(segment.code, 32)
        else:
            rest.append(segment)
    return state, rest


def armed_state(record, peak_field, target, segments, armed_block):
    state, rest = seed_state(record, peak_field, target, segments)
    start_block = read_words(record)[1] if isinstance(record, str) else record[1]
    channel = Channel(target, Schedule(start_block=start_block, state=state, segments=list(rest)))
    channel.integrate(BLOCK * (armed_block + 1))
    armed = copy.deepcopy(channel.block_states[armed_block])
    armed.rate_p = signed(armed.rate_p + armed.jerk, 64)
    armed.pn = 0
    return armed, rest


def check_handover(folder, record_path, peak, armed_block, records_path, last_count, first_epoch, first_count,
                   word=0, disc_path=None):
    """Track the handed-over peak from its armed block with the loop closed and compare the records.

    word is the aiding word the handover took, and disc_path holds the
    channel's discriminator records to compare as well.
    """
    info, scenario, target, config = load_case(folder)
    spec = scenario.spec
    words = read_words(record_path)
    peak_field = (words[28 + peak // 2] >> (16 * (peak % 2))) & 0xFFFF
    segments = channel_segments(config, target.band)
    armed, rest = armed_state(words, peak_field, target, segments, armed_block)
    with open(os.path.join(folder, "armed.hex"), "w") as handle:
        handle.write(format(armed.pack(), "x") + "\n")
    print(f"check: armed at block {armed_block}: F_o {armed.freq_o:#x} R_o {armed.rate_o:#x} "
          f"period {armed.period} chip {armed.chip} frac {armed.frac:#x}")

    band = target.band
    channel_id = info.get("channel", HANDOVER_CHANNEL[info["case"]])
    schedule = Schedule(start_block=armed_block, state=armed, segments=list(rest), run=1)
    loop = LoopChannel(channel_id, loop_settings(band, spec), LoopGlobals(), MODE_FLL, 1, word=word)
    tracked = TrackedChannel(channel_id, target, schedule, SPACING[band], loop)
    channels = CHANNELS[info["build"]]
    expected = {}
    epoch = 0
    while spec.epoch_start + epoch * spec.epoch_period < last_count:
        expected[epoch] = Expected(epoch=epoch, count=spec.epoch_start + epoch * spec.epoch_period)
        epoch += 1
    scale = 2 if band == BAND_L1 else 1
    last_block = (last_count // scale) // BLOCK
    epochs = scenario.epochs(band, armed_block, last_block)
    for block in range(armed_block, last_block):
        samples_i, samples_q = scenario.tracking_block(band, block)
        tracked.process(block, samples_i, samples_q, scenario.block_valid(band, block), epochs.get(block, ()))
    statuses = loop.statuses
    for snap in tracked.snapshots:
        block = snap.index >> 10
        item = expected[snap.epoch]
        item.entries[channel_id] = Entry.from_snapshot(snap)
        earlier = [status for status in statuses if status.block < block]
        choices = [earlier[-1].word() if earlier else 0]
        choices += [status.word() for status in statuses if status.block == block]
        item.status_choices[channel_id] = choices

    records = [record for record in read_records(records_path, channels) if first_count <= record.count < last_count]
    # no receiver time is set in these runs, so a start block past the run keeps it unset
    cases = compare(records, list(expected.values()), channels, header_check(1 << 40, first_epoch))
    wanted = sorted(epoch for epoch, item in expected.items() if item.entries)
    got = {record.epoch for record in records}
    for epoch in wanted:
        if epoch not in got and expected[epoch].count >= first_count:
            cases.append((epoch, "record", "written", "missing"))
    if disc_path is not None:
        from .loop import DiscRecord
        from .topaiding import compare_disc, read_disc_records
        entries = [(entry, unknown) for entry, unknown in read_disc_records(disc_path)
                   if DiscRecord.unpack(entry).block < last_block]
        disc_cases = compare_disc(loop.records, entries)
        print(f"check: {len(loop.records)} discriminator records expected with word {word:#x}, "
              f"{len(disc_cases)} differences")
        if not loop.records:
            disc_cases.append((-1, "discriminator records", "some", "none expected"))
        cases += disc_cases
    print(f"check: {len(records)} records, {len(wanted)} epochs with the channel, {len(cases)} differences")
    for epoch, name, mine, theirs in cases[:20]:
        print(f"  epoch {epoch} {name}: expected {mine}, seen {theirs}")
    if not wanted:
        print("check: no epoch after the armed block")
        return 1
    if not records:
        print("check: no records were written")
        return 1
    return 1 if cases else 0
