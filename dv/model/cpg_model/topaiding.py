"""Top-level aiding tests: scenarios, timed register scripts and the check of records and registers."""
import os

import numpy as np

from .defs import DEFS
from .loop import AID_RECORD, DiscRecord, LoopChannel, LoopChannelConfig, block_reached, coefficients
from .nco import BAND_L1, BLOCK, Segment, wrap
from .records import Entry, Expected, compare, read_records
from .scenario import SatelliteSpec, Scenario, ScenarioSpec
from .signal import TRACK_RATE, truth_state
from .topcase import (CHANNELS, MODE_PLL, SPACING, channel_band, Script, header_check, loop_config, make_satellite, pn_seed,
                      prediction_ring, staging_words, start_commands)
from .topcorner import ASSIST_RING_BASE, ASSIST_RING_SIZE, ASSIST_WORDS, loop_globals, place_code
from .tracker import STATE_IDLE, STATE_MODES, ChannelControl, TrackedChannel, next_run, next_seq

DISC_RING_BASE = 0x01_6000_0000
DISC_RING_SIZE = 64
LOST_LIMIT = (1 << DEFS["DREC_LOST_W"]) - 1
PRED_RING_BASE = 0x02_0000_0000
PRED_RING_SIZE = 16

REG_CL_THRESH = 0x040C
REG_RECORDS = 0x0444
REG_RECORDS_LOST = 0x0448
REG_LOSSES = 0x0C58
REG_MISMATCHES = 0x043C
REG_IRQ_STATUS = 0x0010
REG_LATE_CORR_COUNT = 0x0304
REG_BLOCK_L1 = 0x0C40
IRQ_WIPE_MISMATCH = 6
MODE_FLL_PLL = 2

CMD_START, CMD_STOP, CMD_AIDING = 1, 2, 4
REFUSE_START_LATE, REFUSE_NOT_RUNNING = 1, 12
CMD_NEXT = 1 << 4
CMD_FLUSH = 1 << 5

# Loop and channel see a register access or command between two dumps of a
# channel only if no dump is near, so every step is placed where no channel
# closes a dump from QUIET_BEFORE L1 blocks before to QUIET_AFTER blocks after
# the block the testbench waits for. The scenarios put every code epoch at the
# same place in the millisecond, which leaves most blocks free. EPOCH_COUNT
# puts that place at sample 450 of an L1 block and 900 of an L5 block. Code
# epochs come 40 counts earlier in the block every millisecond, so both stay
# well inside their blocks for the length of a run.
QUIET_BEFORE = 3
QUIET_AFTER = 2
EPOCH_COUNT = 14 * 2048 + 900

# Blocks of their own band in which the channels of aiding_dump_edge close a
# dump on the block's first sample, all of that integration's samples lying
# in the block before. Each period boundary of the truth is placed half a
# tracking sample ahead of that sample's centre.
EDGE_BLOCKS = {0: 64, 1: 124, 2: 164, 24: 168}


def edge_count(band, block):
    return 2 * BLOCK * block - 0.5 if band == BAND_L1 else BLOCK * block - 0.5


# Register read masks by tag
MASKS = {"aiding": 0x1FF, "chan_status": 0x0100FF77, "loop_status": 0x0200FF07, "lstat": 0xFFFFFFFF,
         "mismatches": 0xFFFFFFFF, "losses": 0xFFFFFFFF, "records": 0xFFFFFFFF, "records_lost": 0xFFFFFFFF,
         "irq": (1 << IRQ_WIPE_MISMATCH) | (1 << DEFS["IRQ_DISC_RECORD"]),
         "irq_late_corr": 1 << DEFS["IRQ_LATE_CORR"], "late_corr_count": 0xFFFFFFFF, "corr_status": 0x00FFFF01}

# Scenarios of the correction table and run numbers, outside the aiding_ names
CORRECTION_SCENARIOS = ("corr_consecutive", "corr_parity_seq", "run_reuse")
# a code period of 1,200 tracking samples on both bands, 1.17 blocks
SHORT_CODE = {BAND_L1: 60, 1: 300}

# corr_parity_seq: a code period of 523,264 / 255 tracking samples, two blocks
# and 4.016 samples, so 255 periods make 511 blocks. Its channel starts in
# L1 block 6, and the first whole integration ends on sample 1,022 of block
# 9 on L1 or block 15 on L5. The next 255 integrations end in even blocks.
PARITY_CODE = {BAND_L1: 100, 1: 513}
PARITY_PERIOD = 523264 / 255
PARITY_CHANNELS = {"l1": 3, "l1l5": 27}
PARITY_START = 6
PARITY_EPOCH = {BAND_L1: 9 * 1024 + 1022, 1: 15 * 1024 + 1022}


def channel_base(channel):
    return 0x4000 + 128 * channel


def loop_base(channel):
    return 0x6000 + 64 * channel


def scale_of(band):
    return 2 if band == BAND_L1 else 1


def band_block(band, l1_block):
    return l1_block * (2 // scale_of(band))


# ---------------------------------------------------------------------------
# Scenarios
# ---------------------------------------------------------------------------
def aiding_spec(name, build, seed=None, length_ms=None):
    """Scenarios of the aiding tests, or None for another name."""
    if name in CORRECTION_SCENARIOS:
        return correction_spec(name, build, seed, length_ms)
    if not name.startswith("aiding_"):
        return None
    rng = np.random.default_rng(seed if seed is not None else 17)
    l5 = build == "l1l5"
    fields = {}
    if name == "aiding_records":
        channels = [0, 1, 2] + ([24] if l5 else [])
        words = {0: 0x8, 1: 0x0, 2: 0x8, 24: 0x8}
        milliseconds = 9
        # the ring holds exactly one record of every recording channel, so
        # while the testbench holds it the same records are refused whatever
        # order the channels' records of one millisecond come in
        # and an error response stops it for a while
        recording = [channel for channel in channels if words[channel] & AID_RECORD]
        corner = dict(measure=True, disc_ring_size=len(recording) + 1)
    elif name == "aiding_switch":
        channels = [0, 1] + ([24] if l5 else [])
        words = {channel: 0x8 for channel in channels}
        milliseconds = 12
        corner = dict(measure=True)
    elif name == "aiding_restart":
        channels = [0] + ([24] if l5 else [])
        words = {channel: 0x8 for channel in channels}
        milliseconds = 10
        corner = {}
    elif name == "aiding_dump_edge":
        channels = [0, 1, 2] + ([24] if l5 else [])
        words = {channel: 0x8 for channel in channels}
        milliseconds = 10
        corner = dict(measure=True, edges={str(channel): EDGE_BLOCKS[channel] for channel in channels})
    elif name == "aiding_weak":
        channels = [0, 1] + ([24] if l5 else [])
        words = {0: 0xC, 1: 0x8, 24: 0xC}
        milliseconds = 9
        # external channels get a symbol a code period that has nothing to do
        # with the data, so their wiped prompts jump by half a cycle at two
        # checks in three and trip the detector
        corner = dict(wrong_wipe=[channel for channel in channels if words[channel] & 6])
        fields = dict(loop_globals=dict(lock_in=2, lock_out=3, mm_window=8, mm_thresh=0))
    else:
        raise SystemExit(f"unknown scenario {name}")
    satellites = []
    for channel in channels:
        item = make_satellite(rng, channel, 40.0)
        if name == "aiding_dump_edge":
            satellites.append(place_code(item, edge_count(item.band, EDGE_BLOCKS[channel]),
                                         100 * item.satellite().length))
        else:
            satellites.append(place_code(item, EPOCH_COUNT, 100 * item.satellite().length))
    if length_ms:
        milliseconds = length_ms
    corner.update(kind=name, words={str(channel): words[channel] for channel in channels})
    return ScenarioSpec(name=name, build=build, seed=int(rng.integers(1, 1 << 30)), counts=40920 * milliseconds,
                        satellites=satellites, corner=corner, **fields)


def short_code_satellite(rng, channel, cn0):
    """A loaded random code of 1,200 tracking samples, without data or secondary code."""
    band = channel_band(channel)
    return SatelliteSpec(channel=channel, band=band, code_length=SHORT_CODE[band],
                         doppler=float(rng.uniform(-3000, 3000)), rate=float(rng.uniform(-1.0, 1.0)),
                         carrier_phase=float(rng.uniform(0, 1)), cn0=cn0, data=False, code_seed=2000 + channel)


def parity_seq_satellite(rng, channel):
    """A static signal on a loaded code whose period is PARITY_PERIOD at the target's own G_nom."""
    band = channel_band(channel)
    length = PARITY_CODE[band]
    item = SatelliteSpec(channel=channel, band=band, code_length=length, carrier_phase=float(rng.uniform(0, 1)),
                         cn0=55.0, data=False, code_seed=2000 + channel, k_aid=0,
                         g_nom=round(length * 2 ** 40 / PARITY_PERIOD))
    # the period boundary half a tracking sample ahead of the epoch sample's centre
    sample = PARITY_EPOCH[band]
    return place_code(item, 2 * sample - 0.5 if band == BAND_L1 else sample - 0.5, 100 * length)


def correction_spec(name, build, seed, length_ms):
    """Integrations ending in consecutive blocks, a SEQ that comes back at one parity, and run numbers
    reused after 256 STARTs."""
    rng = np.random.default_rng(seed if seed is not None else 23)
    l5 = build == "l1l5"
    fields = {}
    if name == "corr_consecutive":
        # every channel FLL_PLL from its START, one integration a code period
        channels = [0] + ([24] if l5 else [])
        satellites = [place_code(short_code_satellite(rng, channel, 55.0), EPOCH_COUNT,
                                 100 * SHORT_CODE[channel_band(channel)]) for channel in channels]
        milliseconds = 4
        corner = dict(mode=MODE_FLL_PLL, short_codes=True, stop_window=True)
    elif name == "corr_parity_seq":
        # PLL only, no DLL, and CL_THRESH 0 so that the channel is never LOST
        channels = [PARITY_CHANNELS[build]]
        satellites = [parity_seq_satellite(rng, channel) for channel in channels]
        milliseconds = 28 if channel_band(channels[0]) == BAND_L1 else 15
        corner = dict(mode=MODE_PLL, short_codes=True, stop_window=True, start_block=PARITY_START)
        fields = dict(dll_bw=0.0, loop_globals=dict(cl_thresh=0))
    else:
        # channel 0 first starts after 255 STARTs, channel 1 runs, stops and
        # starts again 256 STARTs later, and L5 channels 24 and 25 do the same
        channels = [0, 1] + ([24, 25] if l5 else [])
        satellites = []
        for channel in channels:
            item = make_satellite(rng, channel, 45.0)
            satellites.append(place_code(item, EPOCH_COUNT, 100 * item.satellite().length))
        milliseconds = 10
        corner = dict(mode=MODE_FLL_PLL, measure=True, late_start=[0] + ([24] if l5 else []))
    if length_ms:
        milliseconds = length_ms
    corner.update(kind=name, words={str(channel): AID_RECORD for channel in channels})
    return ScenarioSpec(name=name, build=build, seed=int(rng.integers(1, 1 << 30)), counts=40920 * milliseconds,
                        satellites=satellites, corner=corner, **fields)


def truth_segment(scenario, index, sample, error_hz=0.0):
    """A segment from the truth at a tracking sample, with a frequency error."""
    target = scenario.target(index)
    satellite = scenario.satellites[index]
    rate = 20.46e6 if satellite.band == BAND_L1 else 40.92e6
    state = truth_state(satellite, sample, target.k_aid, target.g_nom)
    error = int(round(error_hz / rate * 2 ** 64))
    return Segment(start=scale_of(satellite.band) * sample, freq=state.freq_p + error, rate=state.rate_p,
                   jerk=state.jerk, code=state.code_seg)


def dump_blocks(satellite, start_block, last_block):
    """Blocks of the satellite's band in which a channel on it closes a dump, from the truth code phase.

    A dump closes on the first tracking sample whose centre (band time 2m + 1/2
    on L1, m on L5) is past a period boundary, so the truth is read at the
    centre of the last sample before each block.
    """
    scale = scale_of(satellite.band)
    first, last = band_block(satellite.band, start_block), band_block(satellite.band, last_block + 2)
    counts = scale * BLOCK * np.arange(first, last, dtype=np.float64) + (-1.5 if scale == 2 else -1.0)
    periods = np.floor(satellite.chips(counts) / satellite.length)
    return [first + int(number) for number in np.nonzero(np.diff(periods))[0]]


class Planner:
    """Steps of the run, each at the L1 block the testbench waits for."""

    def __init__(self, spec, scenario, start_block):
        self.spec = spec
        self.scenario = scenario
        self.start_block = start_block
        last = start_block + spec.counts // 2048
        self.dumps = {item.channel: ([] if spec.corner.get("short_codes") else
                                     dump_blocks(satellite, start_block, last))
                      for item, satellite in zip(spec.satellites, scenario.satellites)}
        self.busy = set()
        for item in spec.satellites:
            self.busy |= {block // (2 // scale_of(item.band)) for block in self.dumps[item.channel]}
        self.steps = []

    def quiet(self, block):
        while any(other in self.busy for other in range(block - QUIET_BEFORE, block + QUIET_AFTER + 1)):
            block += 1
        return block

    def add(self, block, *step):
        self.steps.append((block, step))

    def channels(self):
        return [item.channel for item in self.spec.satellites]

    def index_of(self, channel):
        return [item.channel for item in self.spec.satellites].index(channel)

    def band(self, channel):
        return self.spec.satellites[self.index_of(channel)].band

    def dump_block(self, channel, l1_block):
        """The first block of the channel's band at or after an L1 block where it closes a dump."""
        first = band_block(self.band(channel), l1_block)
        return min(block for block in self.dumps[channel] if block >= first)

    def aiding(self, block, channel, word, target, flush=False, next_block=False):
        """AIDING issued in an L1 block for a block of the channel's band.

        With next_block the command names no block, and the target must be
        c + 2 for the block c the testbench waited for.
        """
        self.add(block, "aiding", channel, word, target, flush, next_block)

    def reads(self, block, tags, channels=None):
        for tag in tags:
            if tag in ("aiding", "chan_status", "loop_status", "lstat", "corr_status"):
                for channel in channels or self.channels():
                    self.add(block, "read", tag, channel)
            else:
                self.add(block, "read", tag, None)

    def stop_all(self, block):
        for channel in self.channels():
            self.add(block, "stop", channel, band_block(self.band(channel), block + 3))
        self.add(block, "pause", 40000)
        self.reads(block, ("aiding", "chan_status", "records", "records_lost", "irq"))


def orbital_switches(band, first):
    """Four segments queued at a take-over in a block of the band: one before it and three after."""
    step = band_block(band, 1)
    return [(BLOCK * (first - 2 * step) + 311, 2.0), (BLOCK * (first + 12 * step) + 517, -1.5),
            (BLOCK * (first + 30 * step), 1.0), (BLOCK * (first + 55 * step) + 1023, -2.5)]


def make_plan(spec, scenario, start_block):
    """Orbital segments by channel (given before the START) and the timed steps."""
    planner = Planner(spec, scenario, start_block)
    kind = spec.corner["kind"]
    start = start_block
    orbitals = {}
    if kind == "aiding_records":
        block = planner.quiet(start + 20)
        planner.add(block, "slverr", channel_base(1) + 0x6C, 0x6)
        planner.add(block, "check", channel_base(1) + 0x6C, 0x0, 0xF)
        planner.add(block, "refused", 3, 0xD, block + 4, REFUSE_NOT_RUNNING)
        planner.add(block, "refused", 0, 0xD, block - 6, REFUSE_START_LATE)
        planner.reads(block, ("aiding", "loop_status", "chan_status"))
        hold = planner.quiet(start + 50)
        planner.add(hold, "hold", True)
        release = planner.quiet(hold + 50)
        planner.add(release, "hold", False)
        planner.add(release, "error", True)
        planner.reads(release, ("records", "records_lost"))
        restore = planner.quiet(release + 30)
        planner.add(restore, "error", False)
        planner.stop_all(planner.quiet(restore + 40))
    elif kind == "aiding_switch":
        # The take-over is in the block of a dump, so that dump's integration
        # is the first with the new word. The way back is in the block after
        # a dump, so that dump's integration is the last with the old word.
        first = planner.quiet(start + 50)
        second = planner.quiet(first + 66)
        third = planner.quiet(second + 36)
        last = planner.quiet(third + 36)
        take_over = {channel: planner.dump_block(channel, first + 3) for channel in planner.channels()}
        back = {channel: planner.dump_block(channel, second + 3) + 1 for channel in planner.channels()}
        scalar = {channel: planner.dump_block(channel, third + 3) for channel in planner.channels()}
        for channel in planner.channels():
            orbitals[channel] = orbital_switches(planner.band(channel), take_over[channel])

        # scalar to external, channel 0 code and carrier with FLUSH, channel 1
        # code and aided carrier without (its first command replaced), the L5
        # channel carrier only with FLUSH
        planner.aiding(first, 0, 0xD, take_over[0], flush=True)
        planner.add(first, "segments", 0, [(BLOCK * (take_over[0] + 4), 0.0), (BLOCK * (back[0] + 10) + 100, 0.5)])
        planner.aiding(first, 1, 0xD, take_over[1] + 20)
        planner.aiding(first, 1, 0xB, take_over[1])
        planner.add(first, "segments", 1, [(BLOCK * (take_over[1] + 70), 0.0)])
        if 24 in planner.channels():
            planner.aiding(first, 24, 0xC, take_over[24], flush=True)
            planner.add(first, "segments", 24, [(BLOCK * (take_over[24] + 8), 0.0)])
        planner.reads(first, ("aiding",))

        # and back, in one or two steps
        planner.aiding(second, 0, 0x8, back[0], flush=True)
        planner.aiding(second, 1, 0x9, back[1])
        if 24 in planner.channels():
            planner.aiding(second, 24, 0x9, back[24])
        planner.reads(second, ("aiding", "lstat"))
        planner.aiding(third, 1, 0x8, scalar[1])
        if 24 in planner.channels():
            planner.aiding(third, 24, 0x8, scalar[24], flush=True)
        planner.reads(third, ("aiding",))
        planner.stop_all(last)
    elif kind == "aiding_restart":
        first = planner.quiet(start + 30)
        second = planner.quiet(first + 46)
        restart = planner.quiet(second + 6)
        last = planner.quiet(restart + 80)
        # the pending word's block holds the first dump of run 2 that closes
        # an integration
        pending = restart + 16
        # channel 0 names no block (NEXT), the others the block of a dump
        planner.aiding(first, 0, 0xD, first + 2, next_block=True)
        for channel in planner.channels()[1:]:
            planner.aiding(first, channel, 0xD, planner.dump_block(channel, first + 3))
        for channel in planner.channels():
            planner.aiding(second, channel, 0xB, planner.dump_block(channel, restart + 10))
        planner.reads(second, ("aiding",))
        for channel in planner.channels():
            planner.add(restart, "start", channel, band_block(planner.band(channel), restart + 4), 0x8)
        planner.reads(restart, ("aiding", "chan_status", "loop_status", "lstat"))
        planner.reads(planner.quiet(pending + 10), ("aiding",))
        planner.stop_all(last)
    elif kind == "aiding_dump_edge":
        # Every AIDING names a block in which its channel closes a dump. At the
        # edge blocks that dump is on the block's first sample.
        edges = {int(channel): block for channel, block in spec.corner["edges"].items()}
        l5 = 24 in planner.channels()
        first = planner.quiet(start + 24)
        planner.aiding(first, 0, 0xD, edges[0])
        planner.aiding(first, 1, 0x9, planner.dump_block(1, edges[0] + 14))
        planner.aiding(first, 2, 0xD, planner.dump_block(2, edges[0] + 34))
        if l5:
            planner.aiding(first, 24, 0xD, edges[24])
        planner.reads(first, ("aiding",))
        planner.reads(planner.quiet(edges[0] + 3), ("aiding", "lstat"))

        # channel 0 back with NEXT two blocks ahead of its dump, channel 24
        # back by a command in the L1 block after its previous dump, about
        # when the loop takes that dump
        back = planner.dump_block(0, edges[0] + 34)
        planner.aiding(back - 2, 0, 0x8, back, next_block=True)
        if l5:
            target = planner.dump_block(24, edges[24] // 2 + 30)
            before = max(block for block in planner.dumps[24] if block < target)
            planner.aiding(before // 2 + 1, 24, 0x8, target)
        planner.reads(planner.quiet(back + 3), ("aiding", "lstat"))

        # channel 1 gives the code loop back and hands over the carrier at its
        # edge, named two blocks ahead; channel 2 gives both back at its edge
        planner.aiding(edges[1] - 2, 1, 0xC, edges[1])
        later = planner.quiet(edges[1] + 3)
        planner.reads(later, ("aiding", "lstat"))
        planner.aiding(later, 1, 0x8, planner.dump_block(1, edges[1] + 14))
        planner.aiding(later, 2, 0x8, edges[2])
        planner.reads(later, ("aiding",))
        planner.reads(planner.quiet(edges[2] + 3), ("aiding", "lstat"))
        planner.stop_all(planner.quiet(edges[2] + 8))
    elif kind == "aiding_weak":
        lose = planner.quiet(start + 80)
        last = planner.quiet(lose + 60)
        planner.reads(lose, ("chan_status",))
        planner.add(lose, "global", REG_CL_THRESH, 0xFFFF, "cl_thresh")
        planner.reads(last, ("chan_status", "loop_status", "lstat", "aiding", "mismatches", "losses", "irq"))
        planner.stop_all(planner.quiet(last + 1))
    elif kind in ("corr_consecutive", "corr_parity_seq"):
        # Dumps come in nearly every block, so the STOP meets some in the
        # lane or the loop. BLOCK_L1 is read back after the STOPs to bound
        # which of them the loop may still have taken (see stop_window).
        last = start + spec.counts // 2048 - 8
        planner.reads(last, ("late_corr_count", "irq_late_corr"))
        planner.reads(last, ("chan_status", "loop_status", "corr_status"))
        for channel in planner.channels():
            planner.add(last, "stop", channel, band_block(planner.band(channel), last + 3))
        planner.add(last, "check", REG_BLOCK_L1, last, 0xFFFFFFFF)
        planner.add(last, "pause", 40000)
        planner.reads(last, ("records_lost",))
    elif kind == "run_reuse":
        late = spec.corner["late_start"]
        early = [channel for channel in planner.channels() if channel not in late]
        stop = planner.quiet(start + 80)
        for channel in early:
            planner.add(stop, "stop", channel, band_block(planner.band(channel), stop + 3))
        burst = planner.quiet(stop + 6)
        for channel in early + late:
            band = planner.band(channel)
            planner.add(burst, "burst", channel, 255, band_block(band, burst + 1000))
            planner.add(burst, "stop", channel, band_block(band, burst + 3))
        planner.reads(burst, ("chan_status", "loop_status"))
        restart = planner.quiet(burst + 8)
        for channel in planner.channels():
            planner.add(restart, "start", channel, band_block(planner.band(channel), restart + 4), AID_RECORD,
                        MODE_FLL_PLL)
        planner.reads(restart, ("chan_status", "loop_status"))
        check = planner.quiet(restart + 60)
        planner.reads(check, ("late_corr_count", "irq_late_corr"))
        planner.reads(check, ("chan_status", "loop_status", "corr_status", "lstat"))
        planner.stop_all(planner.quiet(check + 1))
    return orbitals, planner.steps


# ---------------------------------------------------------------------------
# Scripts for the testbench
# ---------------------------------------------------------------------------
def channel_configs(spec, start_block):
    """Loop settings of every channel, with the wrong wipe where the scenario has it."""
    configs = {}
    symbols = {}
    for index, item in enumerate(spec.satellites):
        config = loop_config(item.band, spec, item)
        if item.channel in spec.corner.get("wrong_wipe", ()):
            scenario = Scenario(spec)
            block = band_block(item.band, start_block)
            _, schedule = scenario.start_schedule(index, block, 1, pn_seed(item.channel))
            pattern = (0, 1, 1, 0, 0, 1)
            symbols[item.channel] = [pattern[number % len(pattern)] for number in range(128 * ASSIST_WORDS)]
            config = LoopChannelConfig(**{**config.__dict__, "assist_en": True, "sym_len": 1,
                                          "assist_start": wrap(schedule.state.period + 1, 32)})
        mode = spec.corner.get("mode")
        if mode == MODE_FLL_PLL or spec.corner.get("short_codes"):
            # filters designed for the real code period, with an FLL in FLL_PLL
            satellite = item.satellite()
            rate = TRACK_RATE[item.band]
            period = satellite.length / satellite.code_rate
            fields = coefficients(spec.pll_bw, 5.0 if mode == MODE_FLL_PLL else 0.0, spec.dll_bw,
                                  spec.int_len * period, rate, 0.4)
            config = LoopChannelConfig(**{**config.__dict__, **fields})
        configs[item.channel] = config
    return configs, symbols


def wrong_assist_ring(script, channel, symbols):
    base = ASSIST_RING_BASE + 0x1000 * channel
    ring = 0x1000 + 32 * (64 + channel)
    script.comment(f"assistance ring of channel {channel}, symbols unrelated to the data")
    for word in range(ASSIST_WORDS):
        bits = symbols[128 * word:128 * word + 128]
        script.poke(base + 16 * word, sum(bit << number for number, bit in enumerate(bits)))
    script.write(ring + 0x00, base)
    script.write(ring + 0x04, base >> 32)
    script.write(ring + 0x08, ASSIST_RING_SIZE)
    script.write(ring + 0x10, ASSIST_WORDS)
    script.write(ring + 0x14, 1)


def write_scripts(folder, start_block):
    """start.txt (rings and START of every channel) and run.txt (the timed steps)."""
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    wanted = spec.corner.get("start_block")
    if wanted is not None and start_block != wanted:
        raise SystemExit(f"scenario {spec.name} is placed for a START in L1 block {wanted}, not {start_block}")
    scenario = Scenario(spec)
    orbitals, steps = make_plan(spec, scenario, start_block)
    configs, symbols = channel_configs(spec, start_block)
    words = {int(channel): word for channel, word in spec.corner["words"].items()}

    script = Script()
    ring = 0x1000 + 32 * DEFS["RING_DISC"]
    script.comment("discriminator record ring")
    script.write(ring + 0x00, DISC_RING_BASE)
    script.write(ring + 0x04, DISC_RING_BASE >> 32)
    script.write(ring + 0x08, spec.corner.get("disc_ring_size", DISC_RING_SIZE))
    script.write(ring + 0x14, 1)
    tails = {}
    for index, item in enumerate(spec.satellites):
        channel = item.channel
        if channel in symbols:
            wrong_assist_ring(script, channel, symbols[channel])
        segments = [truth_segment(scenario, index, sample, error) for sample, error in orbitals.get(channel, ())]
        if segments:
            prediction_ring(script, channel, segments)
        tails[channel] = len(segments)
    start_commands(script, spec, scenario, start_block, words, configs, spec.corner.get("mode", MODE_PLL),
                   spec.corner.get("late_start", ()))
    script.save(os.path.join(folder, "start.txt"))

    run = Script()
    waited = None
    for block, step in steps:
        if block != waited:
            run.lines.append(f"B {block}")
            waited = block
        kind = step[0]
        if kind == "aiding":
            _, channel, word, target_block, flush, next_block = step
            base = channel_base(channel)
            run.comment(f"AIDING {word:#x} at block {target_block} for channel {channel}"
                        + (" with FLUSH" if flush else ""))
            run.write(base + 0x6C, word)
            if not next_block:
                run.write(base + 0x04, target_block)
            run.write(base + 0x00, CMD_AIDING | (CMD_FLUSH if flush else 0) | (CMD_NEXT if next_block else 0))
            run.check(base + 0x60, 0x104, 0x1FF)
            run.check(base + 0x64, target_block)
        elif kind == "refused":
            _, channel, word, target_block, code = step
            base = channel_base(channel)
            run.comment(f"AIDING refused with code {code}")
            run.write(base + 0x6C, word)
            run.write(base + 0x04, target_block)
            run.write(base + 0x00, CMD_AIDING)
            run.check(base + 0x60, 0x108 | (code << 4), 0x1FF)
        elif kind == "segments":
            _, channel, switches = step
            index = [item.channel for item in spec.satellites].index(channel)
            ring_base = PRED_RING_BASE + 0x10000 * channel
            run.comment(f"steering segments of channel {channel}")
            for sample, error in switches:
                word = truth_segment(scenario, index, sample, error).pack()
                entry = ring_base + 32 * (tails[channel] % PRED_RING_SIZE)
                run.poke(entry, word & ((1 << 128) - 1))
                run.poke(entry + 16, word >> 128)
                tails[channel] += 1
            run.write(0x1000 + 32 * channel + 0x10, tails[channel] % PRED_RING_SIZE)
        elif kind == "start":
            _, channel, target_block, word = step[:4]
            mode = step[4] if len(step) > 4 else MODE_PLL
            index = [item.channel for item in spec.satellites].index(channel)
            _, schedule = scenario.start_schedule(index, target_block, 2, pn_seed(channel))
            base = channel_base(channel)
            run.comment(f"START of channel {channel} at block {target_block}")
            for number, value in enumerate(staging_words(schedule.state)):
                run.write(base + 0x10 + 4 * number, value)
            run.write(base + 0x6C, word)
            run.write(base + 0x04, target_block)
            run.write(base + 0x08, mode)
            run.write(base + 0x00, CMD_START)
            run.check(base + 0x60, 0x5, 0x1FF)
        elif kind == "burst":
            # STARTs for a block far ahead, each replacing the last before the
            # lane acts on it, so none of them runs
            _, channel, count, target_block = step
            base = channel_base(channel)
            run.comment(f"{count} STARTs of channel {channel} for block {target_block}")
            run.write(base + 0x04, target_block)
            run.write(base + 0x08, MODE_FLL_PLL)
            for _ in range(count):
                run.write(base + 0x00, CMD_START)
            run.check(base + 0x60, 0x5, 0x1FF)
        elif kind == "stop":
            _, channel, target_block = step
            base = channel_base(channel)
            run.write(base + 0x04, target_block)
            run.write(base + 0x00, CMD_STOP)
            run.check(base + 0x60, 0x6, 0x1FF)
        elif kind == "global":
            run.write(step[1], step[2])
        elif kind == "slverr":
            run.lines.append(f"S {step[1]:04x} {step[2]:08x}")
        elif kind == "check":
            run.check(step[1], step[2], step[3])
        elif kind == "pause":
            run.lines.append(f"P {step[1]}")
        elif kind == "hold":
            run.lines.append(f"H {int(step[1])}")
        elif kind == "error":
            run.lines.append(f"E {int(step[1])}")
        elif kind == "read":
            _, tag, channel = step
            run.lines.append(f"L {read_address(tag, channel):04x} {tag_name(tag, channel)}")
    run.save(os.path.join(folder, "run.txt"))
    return 0


def read_address(tag, channel):
    return {"aiding": lambda: loop_base(channel) + 0x3C, "chan_status": lambda: channel_base(channel) + 0x0C,
            "loop_status": lambda: loop_base(channel) + 0x34, "lstat": lambda: loop_base(channel) + 0x38,
            "mismatches": lambda: REG_MISMATCHES, "losses": lambda: REG_LOSSES, "records": lambda: REG_RECORDS,
            "records_lost": lambda: REG_RECORDS_LOST, "irq": lambda: REG_IRQ_STATUS,
            "irq_late_corr": lambda: REG_IRQ_STATUS, "late_corr_count": lambda: REG_LATE_CORR_COUNT,
            "corr_status": lambda: 0x7004 + 32 * channel}[tag]()


def tag_name(tag, channel):
    return tag if channel is None else f"{tag}:{channel}"


# ---------------------------------------------------------------------------
# Model run
# ---------------------------------------------------------------------------
class Run:
    """One run of a channel: its lane, loop and channel control state."""

    def __init__(self, scenario, spec, index, block, run, word, config, symbols, globals_, mode=MODE_PLL):
        item = spec.satellites[index]
        target, schedule = scenario.start_schedule(index, block, run, pn_seed(item.channel))
        self.loop = LoopChannel(item.channel, config, globals_, mode, run, symbols, word)
        state = {value: key for key, value in STATE_MODES.items()}[mode]
        self.control = ChannelControl(self.loop, state)
        self.tracked = TrackedChannel(item.channel, target, schedule, SPACING[item.band], self.loop, self.control)
        self.band = item.band
        self.end_block = None
        self.flushed = []


class ModelRun:
    def __init__(self, folder, start_block):
        self.spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
        self.scenario = Scenario(self.spec)
        self.start_block = start_block
        self.orbitals, self.steps = make_plan(self.spec, self.scenario, start_block)
        self.configs, self.symbols = channel_configs(self.spec, start_block)
        self.globals = loop_globals(self.spec)
        self.words = {int(channel): word for channel, word in self.spec.corner["words"].items()}
        self.runs = {}
        self.expected_reads = []
        # ring 132 entries left while the testbench holds the ring, loss counts
        # by channel, and records by channel that reached the ring or not
        self.room = None
        self.losses = {}
        self.written = []
        self.dropped = []
        self.formed = {}
        # per channel the run and mailbox numbers of cpg_chan and those the
        # lane last acted on
        channels = [item.channel for item in self.spec.satellites]
        self.numbers = {channel: dict(run=0, seq=0, lane_run=0, lane_seq=0) for channel in channels}
        self.mode = self.spec.corner.get("mode", MODE_PLL)
        # With a stop window the loops run on to the lane's last block, so
        # the model holds every record the design may write before the STOP.
        self.loop_past_stop = bool(self.spec.corner.get("stop_window"))
        # record entries compared and those flagged LATE_CORR, by channel and run
        self.entry_tally = {}
        late = self.spec.corner.get("late_start", ())
        for index, item in enumerate(self.spec.satellites):
            if item.channel in late:
                self.runs[item.channel] = []
                continue
            run = Run(self.scenario, self.spec, index, band_block(item.band, start_block),
                      self.command(item.channel, True, True), self.words[item.channel], self.configs[item.channel],
                      self.symbols.get(item.channel), self.globals, self.mode)
            run.tracked.schedule.segments = [truth_segment(self.scenario, index, sample, error)
                                              for sample, error in self.orbitals.get(item.channel, ())]
            run.tracked.nco.begin()
            run.tracked.nco.extend()
            self.runs[item.channel] = [run]

    def current(self, channel):
        return self.runs[channel][-1] if self.runs[channel] else None

    def command(self, channel, start, acted):
        """A mailbox entry of the channel; returns its run number."""
        numbers = self.numbers[channel]
        numbers["seq"] = next_seq(numbers["seq"], numbers["lane_seq"])
        if start:
            numbers["run"] = next_run(numbers["run"], numbers["lane_run"])
        if acted:
            numbers["lane_seq"] = numbers["seq"]
            if start:
                numbers["lane_run"] = numbers["run"]
        return numbers["run"]

    def index_of(self, channel):
        return [item.channel for item in self.spec.satellites].index(channel)

    def apply(self, block, step):
        kind = step[0]
        if kind == "aiding":
            _, channel, word, target_block, flush, _ = step
            run = self.current(channel)
            run.loop.aiding(word, target_block)
            if flush:
                nco = run.tracked.nco
                kept = nco.segments[:nco.segment_position]
                first = BLOCK * target_block
                for sample, segment, late in nco.segments[nco.segment_position:]:
                    if sample >= first:
                        run.flushed.append(sample)
                    else:
                        kept.append((sample, segment, late))
                nco.segments = kept
        elif kind == "segments":
            _, channel, switches = step
            run = self.current(channel)
            nco = run.tracked.nco
            index = self.index_of(channel)
            for sample, error in switches:
                if sample < BLOCK * nco.next_block:
                    raise SystemExit(f"segment at {sample} comes after the lane has passed it")
                nco.segments.append((sample, truth_segment(self.scenario, index, sample, error), False))
        elif kind == "start":
            _, channel, target_block, word = step[:4]
            mode = step[4] if len(step) > 4 else MODE_PLL
            old = self.current(channel)
            if old is not None:
                old.loop.active = False
                if old.end_block is None:
                    old.end_block = target_block
            index = self.index_of(channel)
            run = Run(self.scenario, self.spec, index, target_block, self.command(channel, True, True), word,
                      self.configs[channel], self.symbols.get(channel), self.globals, mode)
            self.runs[channel].append(run)
        elif kind == "burst":
            _, channel, count, _ = step
            for _ in range(count):
                self.command(channel, True, False)
        elif kind == "stop":
            _, channel, target_block = step
            self.command(channel, False, True)
            run = self.current(channel)
            if run is not None:
                if not self.loop_past_stop:
                    run.loop.active = False
                    run.loop.clear_word()
                run.control.state = STATE_IDLE
                run.control.reason = 1
                if run.end_block is None:
                    run.end_block = target_block
        elif kind == "global":
            setattr(self.globals, step[3], step[2])
        elif kind == "hold":
            self.room = self.spec.corner.get("disc_ring_size", DISC_RING_SIZE) - 1 if step[1] else None
        elif kind == "error":
            # the next entry answers with an error, which stops the ring until
            # it is enabled again, so no record of that time reaches it
            self.room = 0 if step[1] else None
        elif kind == "read":
            _, tag, channel = step
            mask = MASKS[tag]
            if tag == "loop_status" and not (self.current(channel) and self.current(channel).loop.active):
                # the mode an inactive channel shows is left open
                mask &= ~0x6
            self.expected_reads.append((block, tag_name(tag, channel), self.expected(tag, channel, block), mask))

    def expected(self, tag, channel, block=None):
        if tag == "aiding":
            loop = self.current(channel).loop
            value = loop.word
            if loop.pending is not None:
                value |= (loop.pending[0] << 4) | 0x100
            return value
        numbers = self.numbers.get(channel)
        if tag == "chan_status":
            run = self.current(channel)
            state, reason = (run.control.state, run.control.reason) if run else (STATE_IDLE, 1)
            enabled = state in (2, 3, 4)
            return state | (reason << 4) | (numbers["run"] << 8) | (int(enabled) << 24)
        if tag == "loop_status":
            run = self.current(channel)
            if run is None:
                return numbers["run"] << 8
            loop = run.loop
            return (int(loop.active) | (loop.mode << 1) | (numbers["run"] << 8) | (int(loop.sticky_mismatch) << 25))
        if tag == "corr_status":
            run = self.current(channel)
            running = run is not None and run.end_block is None
            return int(running) | (numbers["lane_run"] << 8) | (numbers["lane_seq"] << 16)
        if tag in ("late_corr_count", "irq_late_corr"):
            count = sum(len([late for late in run.tracked.nco.late_corrections
                             if late < band_block(run.band, block)])
                        for runs in self.runs.values() for run in runs)
            return count if tag == "late_corr_count" else int(count > 0) << DEFS["IRQ_LATE_CORR"]
        if tag == "lstat":
            loop = self.current(channel).loop
            return loop.statuses[-1].word() if loop.statuses else 0
        every = [run for runs in self.runs.values() for run in runs]
        if tag == "mismatches":
            return sum(run.loop.detections for run in every)
        if tag == "losses":
            return sum(run.control.losses for run in every)
        if tag == "records":
            return len(self.written)
        if tag == "records_lost":
            return len(self.dropped)
        if tag == "irq":
            value = 0
            if any(run.loop.detections for run in every):
                value |= 1 << IRQ_WIPE_MISMATCH
            if any(run.loop.records for run in every):
                value |= 1 << DEFS["IRQ_DISC_RECORD"]
            return value
        raise SystemExit(f"unknown read {tag}")

    def simulate(self):
        spec = self.spec
        scenario = self.scenario
        last = max(block for block, _ in self.steps) + 4
        by_block = {}
        for block, step in self.steps:
            by_block.setdefault(block, []).append(step)
        epochs = {band: scenario.epochs(band, band_block(band, self.start_block), band_block(band, last + 1))
                  for band in scenario.bands()}
        for l1_block in range(self.start_block, last):
            for step in by_block.get(l1_block, ()):
                self.apply(l1_block, step)
            for band in scenario.bands():
                for block in range(band_block(band, l1_block), band_block(band, l1_block + 1)):
                    self.process(band, block, epochs[band].get(block, ()))

    def process(self, band, block, epochs):
        members = [run for runs in self.runs.values() for run in runs
                   if run.band == band and (run.end_block is None or block < run.end_block)]
        if not members:
            return
        samples_i, samples_q = self.scenario.tracking_block(band, block)
        valid = self.scenario.block_valid(band, block)
        for run in members:
            run.tracked.process(block, samples_i, samples_q, valid, epochs)
            self.ring(run)

    def ring(self, run):
        """Loss counts and the ring for the records a run formed since the last call."""
        channel = run.loop.channel
        first = self.formed.get(id(run), 0)
        for record in run.loop.records[first:]:
            record.lost = self.losses.get(channel, 0)
            self.losses[channel] = 0
            if self.room == 0:
                self.losses[channel] = min(LOST_LIMIT, self.losses[channel] + 1 + record.lost)
                self.dropped.append(record)
                continue
            if self.room is not None:
                self.room -= 1
            self.written.append(record)
        self.formed[id(run)] = len(run.loop.records)

    def records(self):
        return list(self.written)


# ---------------------------------------------------------------------------
# Check
# ---------------------------------------------------------------------------
def read_disc_records(path):
    """Ring entries as the testbench saved them: 8 beats a line, beat 0 first."""
    entries = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            if len(words) != DEFS["DREC_BEATS"]:
                raise SystemExit(f"{path}: a line of {len(words)} beats")
            text = "".join(reversed(words)).lower()
            unknown = any(character in "xz" for character in text)
            entries.append((int(text.replace("x", "0").replace("z", "0"), 16), unknown))
    return entries


def compare_disc(model_records, entries):
    """Cases (where, field, expected, seen) between the model's records and the ring's."""
    cases = []
    seen_by_channel = {}
    for entry, unknown in entries:
        record = DiscRecord.unpack(entry)
        if unknown:
            cases.append((f"channel {record.channel} block {record.block}", "record", "known bits", "X"))
        if entry >> DEFS["DREC_W"] - 6 * 32:
            cases.append((f"channel {record.channel} block {record.block}", "words 26 to 31", 0,
                          hex(entry >> DEFS["DREC_W"] - 6 * 32)))
        spare = entry & ((0xFF << 40) | 0xC0)
        if spare:
            cases.append((f"channel {record.channel} block {record.block}", "unused bits", 0, hex(spare)))
        seen_by_channel.setdefault(record.channel, []).append(record)
    wanted_by_channel = {}
    for record in model_records:
        wanted_by_channel.setdefault(record.channel, []).append(DiscRecord.unpack(record.pack()))
    for channel in sorted(set(seen_by_channel) | set(wanted_by_channel)):
        wanted = wanted_by_channel.get(channel, [])
        seen = seen_by_channel.get(channel, [])
        for number in range(max(len(wanted), len(seen))):
            if number >= len(seen):
                mine = wanted[number]
                cases.append((f"channel {channel} run {mine.run} block {mine.block}", "record", "written", "missing"))
                continue
            if number >= len(wanted):
                theirs = seen[number]
                cases.append((f"channel {channel} run {theirs.run} block {theirs.block}", "record", "none",
                              "written"))
                continue
            mine, theirs = wanted[number], seen[number]
            for name in DiscRecord.FIELDS:
                if getattr(mine, name) != getattr(theirs, name):
                    cases.append((f"channel {channel} run {mine.run} block {mine.block}", name,
                                  hex(int(getattr(mine, name))), hex(int(getattr(theirs, name)))))
    return cases


def dump_turn(record, band):
    """The lane turn that sent the record's closing dump."""
    return (record.count // scale_of(band) + 31) >> 10


def stop_window(model, records, entries):
    """The model's records each channel's ring entries must match, given how many were seen.

    The STOP reaches the loop while L1 block s is current, and the loop takes
    no dump after it, so a channel's records are the first n of the model's.
    We require every record from lane turns up to band(s) - 2, which end
    before block band(s) - 1 is complete, and refuse those from turns that
    start after block s. Records of the turns between may be there or not.
    """
    stop = max(block for block, step in model.steps if step[0] == "stop")
    band_of = {item.channel: item.band for item in model.spec.satellites}
    seen = {}
    for entry, _ in entries:
        channel = DiscRecord.unpack(entry).channel
        seen[channel] = seen.get(channel, 0) + 1
    wanted = []
    for channel, band in band_of.items():
        mine = [record for record in records if record.channel == channel]
        turns = [dump_turn(record, band) for record in mine]
        required = sum(1 for turn in turns if turn <= band_block(band, stop) - 2)
        allowed = sum(1 for turn in turns if turn < band_block(band, stop + 1) - 1)
        number = min(max(seen.get(channel, 0), required), allowed)
        print(f"check: channel {channel} STOP in L1 block {stop}, {required} to {allowed} records, "
              f"{seen.get(channel, 0)} seen, last seen from turn {turns[number - 1] if number else None}")
        wanted += mine[:number]
    return wanted


def truth_count_cases(spec, scenario, model_records):
    """COUNT of every record against the truth's code epoch, within a quarter chip."""
    cases = []
    worst = 0.0
    for record in model_records:
        index = [item.channel for item in spec.satellites].index(record.channel)
        satellite = scenario.satellites[index]
        chips = float(satellite.chips(float(record.count)))
        error = (chips + satellite.length / 2) % satellite.length - satellite.length / 2
        # one tracking sample is 0.05 chip on L1 and 0.25 chip on L5
        limit = (0.05 if satellite.band == BAND_L1 else 0.25) + 0.05
        worst = max(worst, abs(error))
        if abs(error) > limit:
            cases.append((f"channel {record.channel} block {record.block}", "COUNT against the truth",
                          f"a code epoch within {limit} chip", f"{error:+.3f} chip"))
    print(f"check: {len(model_records)} model records, COUNT within {worst:.4f} chip of the truth's code epoch")
    return cases


def read_registers(path):
    values = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) == 2:
                values.append((words[0], int(words[1], 16)))
            elif words:
                raise SystemExit(f"{path}: cannot read '{line.strip()}'")
    return values


def register_cases(model, path):
    cases = []
    seen = read_registers(path)
    if len(seen) != len(model.expected_reads):
        cases.append(("registers", "reads", len(model.expected_reads), len(seen)))
    for (block, name, value, mask), (seen_name, seen_value) in zip(model.expected_reads, seen):
        if seen_name != name:
            cases.append((f"block {block}", "read", name, seen_name))
        elif (seen_value ^ value) & mask:
            cases.append((f"block {block}", name, f"{value:#010x} under {mask:#010x}", f"{seen_value:#010x}"))
    return cases


def measurement_cases(model, records_path, first_epoch):
    """Measurement records up to the STOP against the model's snapshots."""
    spec = model.spec
    stop = max(block for block, step in model.steps if step[0] == "stop")
    last_count = 2 * BLOCK * (stop - QUIET_BEFORE)
    channels = CHANNELS[spec.build]
    expected = {}
    epoch = 0
    while spec.epoch_start + epoch * spec.epoch_period < last_count:
        expected[epoch] = Expected(epoch=epoch, count=spec.epoch_start + epoch * spec.epoch_period)
        epoch += 1
    late_flag = 1 << DEFS["SFLAG_LATE_CORR"]
    for channel, runs in model.runs.items():
        # the latest lstat word may come from an earlier run of the channel
        statuses = [status for run in runs for status in run.loop.statuses]
        for run in runs:
            for snap in run.tracked.snapshots:
                if snap.epoch not in expected:
                    continue
                key = (channel, run.loop.run)
                compared, flagged = model.entry_tally.get(key, (0, 0))
                model.entry_tally[key] = (compared + 1, flagged + int(bool(snap.flags & late_flag)))
                block = snap.index >> 10
                item = expected[snap.epoch]
                item.entries[channel] = Entry.from_snapshot(snap)
                earlier = [status for status in statuses if status.block < block]
                choices = [earlier[-1].word() if earlier else 0]
                choices += [status.word() for status in statuses if status.block == block]
                item.status_choices[channel] = choices
    records = [record for record in read_records(records_path, channels) if record.count < last_count]
    cases = compare(records, list(expected.values()), channels, header_check(model.start_block, first_epoch))
    got = {record.epoch for record in records}
    for epoch, item in expected.items():
        if item.entries and epoch not in got:
            cases.append((epoch, "measurement record", "written", "missing"))
    print(f"check: {len(records)} measurement records up to count {last_count}")
    return [(f"epoch {epoch}", name, mine, theirs) for epoch, name, mine, theirs in cases]


def parity_seq_cases(model, records):
    """A correction whose SEQ equals that of the last one applied at its parity, applied, and seen."""
    cases = []
    notes = []
    for channel, runs in model.runs.items():
        run = runs[0]
        nco = run.tracked.nco
        where = f"channel {channel}"
        applied = sorted((block, correction) for block, (correction, _) in nco.corrections.items()
                         if block < nco.next_block)
        last = {}
        repeats = []
        for block, correction in applied:
            if block & 1 in last and last[block & 1][1].seq == correction.seq:
                first = last[block & 1][0]
                between = sum(1 for other, _ in applied if first < other < block and (other - block) & 1)
                repeats.append((last[block & 1][1], correction, between))
            last[block & 1] = (block, correction)
        mine = [record for record in records if record.channel == channel]
        notes.append(f"{where} {len(run.loop.records)} integrations, {len(applied)} corrections applied, "
                     f"{len(mine)} records compared, late corrections at {sorted(nco.late_corrections)}")
        for before, after, between in repeats:
            shown = [record.block for record in mine if record.block >= after.block]
            notes.append(f"{where} SEQ {after.seq} due at block {after.block} (dF {after.dfreq:#x}) follows SEQ "
                         f"{before.seq} due at block {before.block}, {between} corrections of the other parity "
                         f"between, first record after it from block {shown[0] if shown else None}")
        seen = [after for _, after, between in repeats
                if between == 255 and after.dfreq and any(record.block >= after.block for record in mine)]
        if not seen:
            cases.append((where, "a correction with the SEQ last applied at its parity, after 255 of the other",
                          "applied with dF not 0 and a record compared after it", f"{len(repeats)} repeats"))
        if nco.late_corrections:
            cases.append((where, "late corrections in the model", "none", sorted(nco.late_corrections)))
        if len(mine) < 258:
            cases.append((where, "records compared", "258 or more", len(mine)))
    return cases, notes


def corner_cases(model, records=()):
    """What the scenario is built to show, in the model's own run."""
    kind = model.spec.corner["kind"]
    cases = []
    notes = []
    if kind == "aiding_switch":
        for channel, runs in model.runs.items():
            run = runs[0]
            used = sorted({word for _, word in run.loop.words_used})
            external = [record for record in run.loop.records if record.aiding & 6 == 4]
            if external:
                notes.append(f"channel {channel} R_o {external[0].rate_o} at its first external record")
                if external[0].rate_o == 0:
                    cases.append((f"channel {channel}", "R_o at the take-over", "not 0", 0))
            notes.append(f"channel {channel} words {[hex(word) for word in used]}, "
                         f"{len(run.flushed)} segments flushed")
        # every AIDING that takes effect must meet a dump in its block or the block before
        for block, step in model.steps:
            if step[0] != "aiding" or (step[1] == 1 and step[2] == 0xD):
                continue
            _, channel, word, target, _, _ = step
            records = model.runs[channel][0].loop.records
            edge = [record for record in records if record.block in (target, target - 1)]
            notes.append(f"channel {channel} AIDING {word:#x} at block {target}: "
                         + ", ".join(f"block {record.block} word {record.aiding:#x}" for record in edge))
            held = edge and (edge[0].aiding == word) == (edge[0].block == target)
            if not held:
                cases.append((f"channel {channel}", f"AIDING at block {target}", "a dump in that block or the one "
                              "before, with the word as the rule says", notes[-1]))
        if len(model.runs[0][0].flushed) != 4:
            cases.append(("channel 0", "segments flushed", 4, len(model.runs[0][0].flushed)))
        if model.runs[1][0].flushed:
            cases.append(("channel 1", "segments flushed", 0, len(model.runs[1][0].flushed)))
    if kind == "aiding_dump_edge":
        edges = {int(channel): block for channel, block in model.spec.corner["edges"].items()}
        for block, step in model.steps:
            if step[0] != "aiding":
                continue
            _, channel, word, target, _, _ = step
            run = model.runs[channel][0]
            records = run.loop.records
            later = [number for number, record in enumerate(records) if block_reached(record.block, target)]
            where = f"channel {channel} AIDING {word:#x} at block {target}"
            if not later or later[0] == 0:
                cases.append((where, "records on both sides", "some", "none"))
                continue
            after, before = records[later[0]], records[later[0] - 1]
            sample = after.count // scale_of(run.band)
            notes.append(f"{where}: block {before.block} word {before.aiding:#x}, block {after.block} word "
                         f"{after.aiding:#x} (epoch sample {sample - BLOCK * after.block} of the block)")
            if after.block != target or after.aiding != word or before.aiding == word:
                cases.append((where, "the new word from the dump in that block on",
                              "a dump in the block with the new word, the old word before", notes[-1]))
            if edges.get(channel) == target and sample != BLOCK * target:
                cases.append((where, "dump on the block's first sample", BLOCK * target, sample))
    if kind == "aiding_records":
        carried = [record for record in model.written if record.lost]
        notes.append(f"{len(model.dropped)} records refused or answered with an error, LOST carried by "
                     f"{len(carried)} records ({sorted({record.lost for record in carried})})")
        # a lost record that carried a count adds it again, so some count must pass 2
        if not model.dropped or {record.channel for record in carried} != {record.channel for record in model.dropped} \
                or max(record.lost for record in carried) < 3:
            cases.append(("ring 132", "records lost and carried", "a carrier for every channel, a count over 2",
                          notes[-1]))
    if kind == "aiding_restart":
        for channel, runs in model.runs.items():
            first = {record.aiding for record in runs[0].loop.records}
            second = {record.aiding for record in runs[1].loop.records}
            notes.append(f"channel {channel} run 1 words {sorted(first)}, run 2 words {sorted(second)}")
            if 0xD not in first or second != {0x8}:
                cases.append((f"channel {channel}", "words", "0xd in run 1, only 0x8 in run 2",
                              f"{sorted(first)}, {sorted(second)}"))
    if kind == "aiding_weak":
        for channel, runs in model.runs.items():
            run = runs[0]
            statuses = run.loop.statuses
            external = channel in model.spec.corner["wrong_wipe"]
            lost = any(status.lost for status in statuses)
            notes.append(f"channel {channel} detections {run.loop.detections}, LOST {int(lost)}, "
                         f"state changes {run.control.changes}, Costas integrations "
                         f"{sum(status.costas for status in statuses)}")
            if external and (run.loop.detections < 2 or not lost or run.control.changes or run.loop.fallback
                             or any(status.costas for status in statuses[1:])):
                cases.append((f"channel {channel}", "held externally",
                              "two detections or more, LOST, no fallback or state change", notes[-1]))
            if not external and [change[1] for change in run.control.changes] != [5]:
                cases.append((f"channel {channel}", "scalar channel", "LOST", run.control.changes))
    if kind == "corr_consecutive":
        for channel, runs in model.runs.items():
            blocks = [record.block for record in runs[0].loop.records]
            pairs = sum(1 for before, after in zip(blocks, blocks[1:]) if after == before + 1)
            notes.append(f"channel {channel} {len(blocks)} integrations, {pairs} in consecutive blocks")
            if pairs < 4:
                cases.append((f"channel {channel}", "integrations ending in consecutive blocks", "4 or more", pairs))
    if kind == "corr_parity_seq":
        more, lines = parity_seq_cases(model, records)
        cases += more
        notes += lines
    if kind == "run_reuse":
        # a restarted channel comes 256 STARTs after its first run, which
        # wrote corrections, and a late one 256 STARTs after the reset
        late = model.spec.corner["late_start"]
        for channel, runs in model.runs.items():
            if channel in late:
                notes.append(f"channel {channel} run {runs[-1].loop.run}")
                continue
            first, again = runs[0], runs[-1]
            notes.append(f"channel {channel} run {first.loop.run} wrote {first.loop.sequence} corrections, run "
                         f"{again.loop.run} follows")
            if not first.loop.sequence or len(runs) != 2:
                cases.append((f"channel {channel}", "corrections of the first run", "some", first.loop.sequence))
        # the LATE_CORR flag is checked clear only where the new runs have entries
        for channel, runs in model.runs.items():
            compared, flagged = model.entry_tally.get((channel, runs[-1].loop.run), (0, 0))
            notes.append(f"channel {channel} run {runs[-1].loop.run}: {compared} record entries, "
                         f"{flagged} with LATE_CORR")
            if not compared or flagged:
                cases.append((f"channel {channel}", "record entries of the new run", "some, none LATE_CORR",
                              f"{compared}, {flagged} LATE_CORR"))
    for note in notes:
        print(f"check: {note}")
    return cases


def check(folder, start_block, disc_path, meas_path, regs_path, first_epoch):
    model = ModelRun(folder, start_block)
    model.simulate()
    records = model.records()
    entries = read_disc_records(disc_path)
    if model.spec.corner.get("stop_window"):
        records = stop_window(model, records, entries)
    cases = compare_disc(records, entries)
    cases += truth_count_cases(model.spec, model.scenario, records)
    cases += register_cases(model, regs_path)
    if model.spec.corner.get("measure"):
        cases += measurement_cases(model, meas_path, first_epoch)
    cases += corner_cases(model, records)
    report = os.path.join(folder, "check.txt")
    with open(report, "w") as handle:
        handle.write(f"{len(records)} records expected\n")
        for where, name, mine, theirs in cases:
            handle.write(f"{where} {name}: expected {mine}, seen {theirs}\n")
    print(f"check: {len(records)} records expected, {len(cases)} differences (details in {report})")
    for where, name, mine, theirs in cases[:30]:
        print(f"  {where} {name}: expected {mine}, seen {theirs}")
    return 1 if cases or not records else 0
