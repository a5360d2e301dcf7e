"""Lane cases: one channel's stimulus and expected dumps for the correlator testbench."""
import os
from dataclasses import dataclass, field

import numpy as np

from . import codes
from .defs import DEFS
from .lane import correlate, snapshots
from .nco import (BAND_L1, BAND_L5, BLOCK, FRAC_W, ONE_CHIP, Channel, Correction, Schedule, correction_block,
                  Segment, Target, signed, wrap)
from .signal import (Satellite, aiding_ratio, band_samples, nominal_code_rate, tracking_stream,
                     truth_state)

PARAM_NAMES = (
    "band", "channel", "run", "first_block", "blocks", "spacing_near", "spacing_far",
    "code_length", "sec_length", "boc", "k_aid", "g_nom", "segments", "corrections",
    "dumps", "snapshots", "samples", "command_seq", "epoch_count",
)

EPOCH_PERIOD = 40920


@dataclass
class LaneCase:
    name: str
    target: Target
    schedule: Schedule
    satellite: Satellite
    channel_id: int
    spacing: tuple
    blocks: int
    seed: int
    epochs: list = field(default_factory=list)
    invalid_blocks: set = field(default_factory=set)
    command_seq: int = 1
    description: str = ""

    @property
    def first_block(self):
        return self.schedule.start_block

    @property
    def first_sample(self):
        return BLOCK * self.first_block

    @property
    def last_sample(self):
        return BLOCK * (self.first_block + self.blocks)

    def channel(self):
        channel = Channel(self.target, self.schedule)
        channel.integrate(self.last_sample + 2 * BLOCK)
        return channel

    def samples(self):
        rng = np.random.default_rng(self.seed)
        band = self.target.band
        scale = 2 if band == BAND_L1 else 1
        first_count = scale * self.first_sample
        codes_i, codes_q = band_samples([self.satellite], first_count, scale * BLOCK * self.blocks, rng)
        return tracking_stream(codes_i, codes_q, band)

    def build(self):
        channel = self.channel()
        samples_i, samples_q = self.samples()
        dumps = correlate(channel, samples_i, samples_q, self.first_sample, self.spacing,
                          self.channel_id, self.schedule.run, self.invalid_blocks, self.last_sample)
        snaps = snapshots(channel, self.epochs, self.channel_id, self.invalid_blocks, self.last_sample)
        return channel, samples_i, samples_q, dumps, snaps

    def command(self):
        return DEFS.pack("CMD", seq=self.command_seq, run=self.schedule.run, kind=DEFS["CMD_START"],
                         block=self.first_block, state=self.schedule.state.pack())

    def tcfg(self):
        target = self.target
        return DEFS.pack("TCFG", code_len=target.length, sec_len=target.sec_length,
                         boc=int(target.boc), band=target.band, kaid=target.k_aid, code_nom=target.g_nom)

    def block_words(self):
        words = []
        band = self.target.band
        for block in range(self.first_block, self.first_block + self.blocks):
            word = 0 if block in self.invalid_blocks else 1
            for number, count in self.epochs:
                sample = count >> 1 if band == BAND_L1 else count
                if sample >> 10 == block:
                    word |= 2 | ((sample & (BLOCK - 1)) << 2) | (wrap(number, 32) << 32)
            words.append(word)
        return words

    def write(self, folder):
        channel, samples_i, samples_q, dumps, snaps = self.build()
        os.makedirs(folder, exist_ok=True)
        target = self.target
        corrections = self.schedule.corrections
        segments = self.schedule.segments

        def hexfile(name, words, width):
            digits = (width + 3) // 4
            with open(os.path.join(folder, name), "w") as handle:
                for word in words or [0]:
                    handle.write(format(wrap(word, width), "0{}x".format(digits)) + "\n")

        params = dict(
            band=target.band, channel=self.channel_id, run=self.schedule.run,
            first_block=self.first_block, blocks=self.blocks, spacing_near=self.spacing[0],
            spacing_far=self.spacing[1], code_length=target.length, sec_length=target.sec_length,
            boc=int(target.boc), k_aid=target.k_aid, g_nom=target.g_nom, segments=len(segments),
            corrections=len(corrections), dumps=len(dumps), snapshots=len(snaps),
            samples=len(samples_i), command_seq=self.command_seq, epoch_count=len(self.epochs),
        )
        hexfile("params.hex", [params[name] for name in PARAM_NAMES], 64)
        hexfile("tcfg.hex", [self.tcfg()], DEFS["TCFG_W"])
        hexfile("code.hex", codes.pack_words(target.code, DEFS["CODE_WORDS_PRIMARY"]), 64)
        secondary = target.secondary if target.secondary is not None else []
        hexfile("secondary.hex", codes.pack_words(secondary, DEFS["CODE_WORDS_SECONDARY"]), 64)
        hexfile("command.hex", [self.command()], DEFS["CMD_W"])
        hexfile("segments.hex", [segment.pack() for segment in segments], DEFS["SEG_W"])
        hexfile("corrections.hex", [entry.pack() for entry in corrections], DEFS["CORR_W"])
        hexfile("corr_visible.hex", [entry.visible_block for entry in corrections], 32)
        sample_words = [(wrap(int(i), 6) << 6) | wrap(int(q), 6) for i, q in zip(samples_i, samples_q)]
        hexfile("samples.hex", sample_words, 12)
        hexfile("blocks.hex", self.block_words(), 64)
        hexfile("dumps.hex", [dump.pack() for dump in dumps], DEFS["DUMP_W"])
        hexfile("snapshots.hex", [snap.pack() for snap in snaps], DEFS["SNAP_W"])
        contexts = [channel.block_states[block].pack()
                    for block in range(self.first_block, self.first_block + self.blocks + 1)]
        hexfile("context.hex", contexts, DEFS["NCO_STATE_W"])
        starts = [channel.state_at(BLOCK * block)
                  for block in range(self.first_block, self.first_block + self.blocks)]
        hexfile("block_start.hex", [state.pack() for state, _ in starts], DEFS["NCO_STATE_W"])
        hexfile("block_rate.hex", [g_rate for _, g_rate in starts], FRAC_W)

        with open(os.path.join(folder, "case.txt"), "w") as handle:
            handle.write(f"name {self.name}\n")
            handle.write(f"seed {self.seed}\n")
            for line in self.description.strip().splitlines():
                handle.write(f"# {line.strip()}\n")
            for name in PARAM_NAMES:
                handle.write(f"{name} {params[name]}\n")
            for dump in dumps:
                handle.write(f"dump index {dump.index} block {dump.block} period {dump.period} "
                             f"flags 0x{dump.flags:x} prompt {dump.sums[2][0]} {dump.sums[2][1]}\n")
            for snap in snaps:
                handle.write(f"snapshot epoch {snap.epoch} index {snap.index} period {snap.period} "
                             f"chip {snap.chip} frac 0x{snap.code_frac:08x} cycles 0x{snap.cycles:08x} "
                             f"carrier 0x{snap.carrier_frac:08x} freq 0x{snap.freq:08x} "
                             f"rate 0x{snap.code_rate:08x}\n")
        return dumps, snaps


def make_target(band, code, secondary=None, boc=False, k_aid=None):
    return Target(band=band, code=code, secondary=secondary, boc=boc,
                  k_aid=aiding_ratio(band) if k_aid is None else k_aid,
                  g_nom=nominal_code_rate(band))


def accumulated_code(channel, sample):
    """Code advance in 2^-40 chip from the START sample to sample."""
    total = 0
    for piece in channel.pieces:
        if piece.first >= sample:
            break
        total += (min(piece.last, sample) - piece.first) * piece.g_rate
    return total


def place_epoch(case, sample, share=0.5):
    """Set the START code phase so that sample is a code epoch, and move the truth with it.

    The code fraction at the epoch sample is about (1 - share) of the last step.
    """
    channel = Channel(case.target, case.schedule)
    channel.integrate(sample + BLOCK)
    before = accumulated_code(channel, sample - 1)
    step = accumulated_code(channel, sample) - before
    span = case.target.length * ONE_CHIP
    position = (-before - 1 - int(step * share)) % span
    state = case.schedule.state
    old = state.chip * ONE_CHIP + state.frac
    state.chip, state.frac = position >> 40, position & (ONE_CHIP - 1)
    shift = ((position - old) % span) / ONE_CHIP
    case.satellite.code_phase += shift


def base_case(name, band, code, seed, start_block, blocks, doppler, rate=0.0, jerk=0.0,
              secondary=None, boc=False, channel_id=0, spacing=(4, 10), cn0=48.0, k_aid=None):
    target = make_target(band, code, secondary, boc, k_aid)
    scale = 2 if band == BAND_L1 else 1
    rng = np.random.default_rng(seed)
    satellite = Satellite(band=band, code=code, origin=scale * BLOCK * start_block,
                          code_phase=float(rng.uniform(0, len(code))),
                          carrier_phase=float(rng.uniform(0, 1)), doppler=doppler, rate=rate,
                          jerk=jerk, secondary=secondary, boc=boc, cn0=cn0,
                          data=codes.random_code(64, rng))
    state = truth_state(satellite, BLOCK * start_block, target.k_aid, target.g_nom)
    state.pn = int(rng.integers(1, 1 << 23))
    schedule = Schedule(start_block=start_block, state=state, run=int(rng.integers(1, 255)))
    return LaneCase(name=name, target=target, schedule=schedule, satellite=satellite,
                    channel_id=channel_id, spacing=spacing, blocks=blocks, seed=seed)


def add_epochs(case, first_count, count, period=EPOCH_PERIOD, number=0):
    case.epochs = [(number + index, first_count + index * period) for index in range(count)]


def case_epoch_block_edges():
    start = 600000
    blocks = 24
    case = base_case("epoch_block_edges", BAND_L1, codes.ca_code(7), 11, start, blocks,
                     doppler=1234.5, channel_id=5, spacing=(3, 9))
    case.description = """Code epochs on the first sample of block first+2 and the last
    sample of block first+21, static Doppler, C/A PRN 7."""
    first_epoch = BLOCK * (start + 2)
    second_epoch = BLOCK * (start + 21) + BLOCK - 1
    state = case.schedule.state
    state.rate_p = 0
    state.jerk = 0
    case.satellite.rate = 0.0
    target = case.target
    wanted = round(target.length * ONE_CHIP / (second_epoch - first_epoch))
    aided = (state.freq * target.k_aid) >> 62
    state.code_seg = signed(wanted - target.g_nom - aided, 32)
    place_epoch(case, first_epoch)
    add_epochs(case, 2 * BLOCK * (start + 3) + 2 * 100, 2)
    return case, [("epoch", first_epoch), ("epoch", second_epoch)]


def case_dump_across_blocks():
    rng = np.random.default_rng(12)
    start = 2100000
    code = codes.random_code(10230, rng)
    secondary = codes.random_code(10, rng)
    case = base_case("dump_across_blocks", BAND_L5, code, 12, start, 90, doppler=-2210.0, rate=-0.8,
                     secondary=secondary, channel_id=26, spacing=(2, 6))
    case.description = """L5 channel with a random 10230-chip code and a 10-chip secondary
    code. Each dump spans about 40 blocks."""
    place_epoch(case, BLOCK * (start + 3) + 517)
    add_epochs(case, BLOCK * (start + 10) + 2 * 33, 2)
    return case, [("epoch", BLOCK * (start + 3) + 517)]


def case_doppler_zero_wrap():
    rng = np.random.default_rng(13)
    start = 1500000
    blocks = 24
    code = codes.random_code(1023, rng)
    case = base_case("doppler_zero_wrap", BAND_L1, code, 13, start, blocks, doppler=0.0,
                     boc=True, channel_id=14, spacing=(5, 12))
    case.description = """BOC(1,1) channel whose Doppler falls through zero on the step from the
    second-last to the last sample of block first+17, which is also a code epoch.
    G is recomputed with a negative F at the next block start."""
    crossing = BLOCK * (start + 17) + BLOCK - 1
    state = case.schedule.state
    rate = -(3 << 22)
    state.rate_p = rate << 8
    state.rate_o = 0
    state.jerk = 0
    state.freq_o = 1 << 20
    steps = crossing - 1 - BLOCK * start
    state.freq_p = signed(-rate // 2 - steps * rate - state.freq_o, 64)
    case.satellite.doppler = state.freq / 2 ** 64 * 20.46e6
    case.satellite.rate = rate / 2 ** 64 * 20.46e6 ** 2
    place_epoch(case, crossing)
    add_epochs(case, 2 * crossing - 2 * 40920 + 2 * 7, 3)
    return case, [("epoch", crossing), ("sign", crossing)]


def case_switch_epoch_measure():
    start = 900000
    blocks = 24
    case = base_case("switch_epoch_measure", BAND_L1, codes.ca_code(23), 14, start, blocks,
                     doppler=-3321.0, rate=0.35, jerk=0.002, channel_id=11, spacing=(4, 8))
    case.description = """A segment switch, a code epoch and a measurement epoch on tracking
    sample 1024(first+9)+301. The segment changes F_p, R_p, J and G_seg. The code
    fraction at the epoch is below G/4, so the L1 snapshot borrows from the chip
    index and the period count, which wraps from 0xFFFFFFFF to 0 there."""
    switch = BLOCK * (start + 9) + 301
    state = case.schedule.state
    case.schedule.segments = [Segment(start=2 * switch, freq=state.freq_p + (5 << 40),
                                      rate=state.rate_p - (1 << 30), jerk=-12345,
                                      code=state.code_seg + 777)]
    state.period = 0xFFFFFFFF
    place_epoch(case, switch, share=0.9)
    add_epochs(case, 2 * switch, 1, number=41)
    case.epochs.append((42, 2 * switch + 2 * 20460))
    return case, [("epoch", switch), ("switch", switch)]


def case_correction_k2():
    start = 300000
    blocks = 48
    case = base_case("correction_k2", BAND_L1, codes.ca_code(3), 15, start, blocks,
                     doppler=845.0, rate=-0.2, channel_id=0, spacing=(2, 4))
    case.description = """Two loop corrections, each computed from the dump in block k and due at
    block k+2. Each entry is visible from the context load of block k+1."""
    _, _, _, dumps, _ = case.build()
    corrections = []
    for number, dump in enumerate(dumps[:2]):
        corrections.append(Correction(seq=number + 1, run=case.schedule.run, block=dump.block + 2,
                                      dfreq=(-1) ** number * (3 << 38), drate=-(5 << 20) * (number + 1),
                                      dcode=1000 * (number + 1), visible_block=dump.block + 1))
    case.schedule.corrections = corrections
    add_epochs(case, 2 * BLOCK * (start + 30) + 2 * 5, 1)
    return case, [("applied", entry.block) for entry in corrections]


def case_stale_correction():
    start = 310000
    blocks = 30
    case = base_case("stale_correction", BAND_L1, codes.ca_code(31), 16, start, blocks,
                     doppler=-1500.0, channel_id=12, spacing=(6, 14))
    case.description = """The correction table holds an entry of the previous run (run - 1), due
    at block first+3, from before the START. It must never be applied. A fresh
    entry of the current run follows and is applied at its block."""
    run = case.schedule.run
    case.schedule.corrections = [
        Correction(seq=7, run=wrap(run - 1, 8), block=start + 3, dfreq=1 << 45, drate=1 << 30,
                   dcode=50000, visible_block=start),
        Correction(seq=8, run=run, block=start + 25, dfreq=-(1 << 37), drate=0, dcode=-300,
                   visible_block=start + 24),
    ]
    add_epochs(case, 2 * BLOCK * (start + 5) + 2 * 1000, 2)
    return case, [("ignored", start + 3), ("applied", start + 25)]


def consecutive_corrections(case, count):
    """The loop's corrections for the first dumps, each due two blocks after its dump.

    The code period is between one and two blocks, so some dumps fall in consecutive
    blocks and their corrections are due in consecutive blocks.
    """
    _, _, _, dumps, _ = case.build()
    run = case.schedule.run
    corrections = []
    for number, dump in enumerate(dumps[:count]):
        corrections.append(Correction(seq=number + 1, run=run, block=dump.block + 2,
                                      dfreq=(-1) ** number * ((number + 2) << 37),
                                      drate=(3 - number) << 22, dcode=(-1) ** number * 150 * (number + 1),
                                      visible_block=dump.block + 1))
    due = [entry.block for entry in corrections]
    if not any(later == earlier + 1 for earlier, later in zip(due, due[1:])):
        raise SystemExit(f"{case.name}: no corrections due in consecutive blocks")
    case.schedule.corrections = corrections
    return [("applied", block) for block in due]


def case_correction_consecutive():
    rng = np.random.default_rng(22)
    start = 330000
    case = base_case("correction_consecutive", BAND_L1, codes.random_code(60, rng), 22, start, 24,
                     doppler=1210.0, rate=0.2, channel_id=5, spacing=(2, 6))
    case.description = """A 60-chip code, a period of 1,200 samples, so dumps fall in consecutive
    blocks. Each of the first eight dumps gets a correction due two blocks later and
    visible from the next block, and every one is applied at its block."""
    corners = consecutive_corrections(case, 8)
    add_epochs(case, 2 * BLOCK * (start + 9) + 2 * 77, 1)
    return case, corners


def case_correction_consecutive_l5():
    rng = np.random.default_rng(23)
    start = 2000000
    case = base_case("correction_consecutive_l5", BAND_L5, codes.random_code(300, rng), 23, start,
                     24, doppler=-980.0, rate=-0.3, channel_id=26, spacing=(1, 3))
    case.description = """The corrections of correction_consecutive on an L5 channel with a
    300-chip code, a period of 1,200 samples."""
    corners = consecutive_corrections(case, 8)
    add_epochs(case, BLOCK * (start + 9) + 2 * 77, 1)
    return case, corners


def state_entering(case, block):
    """NCO state at the first sample of a block, before its events."""
    channel = Channel(case.target, case.schedule)
    channel.integrate(BLOCK * (block + 1))
    return channel.block_states[block]


def correction_edges(case):
    """Corrections at the edges of their arithmetic, each applied before the next is written."""
    start = case.first_block
    run = case.schedule.run
    schedule = case.schedule
    state = schedule.state
    switch = BLOCK * (start + 15) + 500
    scale = 2 if case.target.band == BAND_L1 else 1
    schedule.segments = [
        Segment(start=scale * BLOCK * (start + 12), freq=state.freq_p - (3 << 40),
                rate=state.rate_p + (1 << 28), jerk=-4000, code=state.code_seg - 5000),
        Segment(start=scale * switch, freq=state.freq_p + (1 << 41), rate=state.rate_p - (1 << 29),
                jerk=2500, code=state.code_seg + 9000),
    ]
    # due block, first block that sees it, dF, dR, dG; a dF of None is worked out below
    plan = [
        (start, start, 3 << 40, -(5 << 24), 123456),
        (start + 3, start + 2, None, (1 << 47) - 1, (1 << 31) - 1),
        (start + 4, start + 4, -(1 << 63), -(1 << 47), -(1 << 31)),
        (start + 6, start + 8, 7 << 30, 0, (1 << 31) - 1),
        (start + 9, start + 9, 0, 1 << 20, 5),
        (start + 12, start + 11, -(9 << 38), 3 << 26, -77),
        (start + 15, start + 15, 5 << 38, -(3 << 26), 999),
        (start + 18, start + 17, None, 0, -4321),
        (start + 22, start + 20, 0, -(1 << 40), 0),
    ]
    schedule.corrections = []
    for number, (block, visible, dfreq, drate, dcode) in enumerate(plan):
        if dfreq is None:
            before = state_entering(case, block)
            if number == 1:
                # F_o then wraps past 2^63 half way through the block
                dfreq = signed((1 << 63) - (1 << 48) - before.freq_o, 64)
            else:
                # F changes sign at the block start
                dfreq = signed(-2 * before.freq, 64)
        schedule.corrections.append(Correction(seq=number + 1, run=run, block=block, dfreq=dfreq,
                                               drate=drate, dcode=dcode, visible_block=visible))
    return [("applied", correction_block(entry, start + 1))
            for entry in schedule.corrections] + [("switch", BLOCK * (start + 12))]


def case_correction_edges():
    start = 400000
    case = base_case("correction_edges", BAND_L1, codes.ca_code(19), 18, start, 28,
                     doppler=2480.0, rate=0.5, channel_id=3, spacing=(4, 10))
    case.description = """Nine corrections at the edges of their arithmetic: one due at the START
    block, the largest and most negative dF, dR and dG, F_o wrapping past 2^63 inside
    a block, G_dll wrapping, one two blocks late, one on a block whose first sample
    switches segment, one in a block with a switch at sample 500, one that turns
    F negative, and one of dR alone."""
    corners = correction_edges(case)
    add_epochs(case, 2 * BLOCK * (start + 5) + 2 * 250, 3)
    return case, corners


def case_correction_edges_l5():
    rng = np.random.default_rng(19)
    start = 1800000
    case = base_case("correction_edges_l5", BAND_L5, codes.random_code(10230, rng), 19, start, 28,
                     doppler=-1720.0, rate=-0.4, channel_id=31, spacing=(2, 5))
    case.description = """The corrections of correction_edges on an L5 channel with a random
    10230-chip code."""
    corners = correction_edges(case)
    add_epochs(case, BLOCK * (start + 7) + 2 * 311, 3)
    return case, corners


def case_invalid_block():
    start = 700000
    blocks = 44
    case = base_case("invalid_block", BAND_L1, codes.ca_code(12), 17, start, blocks,
                     doppler=3000.0, channel_id=23, spacing=(1, 31))
    case.description = """Block first+30 is flagged invalid in the ring metadata. The dump that
    covers it carries the invalid flag and the NCOs go on as usual."""
    case.invalid_blocks = {start + 30}
    add_epochs(case, 2 * BLOCK * (start + 30) + 2 * 10, 2)
    return case, []


def offset_corrections(case, first_epoch, blocks_between):
    """R_o not 0 from the START, and corrections where the offset part of a dump is decided.

    A code epoch is placed on the first sample of a block and a correction with dF, dR
    and dG is due at that block, so the dump reports the corrected state. A second
    correction is due at the block after the next epoch, which the dump must not see.
    """
    start = case.first_block
    run = case.schedule.run
    state = case.schedule.state
    state.rate_o = signed(-(7 << 36), 64)
    state.code_dll = signed(-4200, 32)
    place_epoch(case, BLOCK * first_epoch)
    case.schedule.corrections = [
        Correction(seq=1, run=run, block=first_epoch, dfreq=5 << 40, drate=-(3 << 38),
                   dcode=777, visible_block=first_epoch - 1),
    ]
    dumps = case.build()[3]
    after = [dump.index for dump in dumps if dump.index > BLOCK * first_epoch]
    if not after:
        raise SystemExit(f"{case.name}: no code epoch after block {first_epoch}")
    second = (after[0] >> 10) + 1
    case.schedule.corrections.append(
        Correction(seq=2, run=run, block=second, dfreq=-(9 << 39), drate=(1 << 40) + 3,
                   dcode=-31000, visible_block=second - 1))
    corners = [("epoch", BLOCK * first_epoch), ("applied", first_epoch), ("applied", second),
               ("moving", start)]
    return corners, after[0]


def case_offset_epoch_corrections():
    start = 500000
    case = base_case("offset_epoch_corrections", BAND_L1, codes.ca_code(5), 20, start, 30,
                     doppler=-760.0, rate=0.3, channel_id=8, spacing=(3, 8))
    case.description = """The offset part of every dump with R_o not 0, so F_o grows between
    epochs. A correction is due at block first+6, whose first sample is a code epoch,
    and another at the block after the next epoch, which falls in the last 31 samples
    of block first+25 and is sent in the turn of that correction's block."""
    corners, second_epoch = offset_corrections(case, start + 6, 19)
    if (second_epoch & (BLOCK - 1)) < BLOCK - 31:
        raise SystemExit(f"{case.name}: the second epoch {second_epoch} is not near a block end")
    add_epochs(case, 2 * BLOCK * (start + 6), 1)
    return case, corners


def case_offset_epoch_corrections_l5():
    rng = np.random.default_rng(21)
    start = 1900000
    case = base_case("offset_epoch_corrections_l5", BAND_L5, codes.random_code(10230, rng), 21,
                     start, 48, doppler=1330.0, rate=-0.6, channel_id=29, spacing=(1, 4))
    case.description = """The corrections of offset_epoch_corrections on an L5 channel with a
    random 10230-chip code, with the first on the code epoch at the start of block
    first+4."""
    corners, _ = offset_corrections(case, start + 4, 39)
    add_epochs(case, BLOCK * (start + 4), 1)
    return case, corners


def late_correction(case, replacement):
    """A correction written after the lookup of its due block, with or without a replacement.

    An on-time entry of the same parity is applied first, so the table still holds
    an applied entry at the lookup of the late one's due block b. replacement is
    None (no replacement), "before" (the next entry of that parity, due b + 2, is
    written before the lookup of b + 2) or "after" (written after it). An on-time
    entry of the other parity sits between them.
    """
    start = case.first_block
    run = case.schedule.run
    due = start + 5
    scale = 2 if case.target.band == BAND_L1 else 1
    case.schedule.corrections = [
        Correction(seq=1, run=run, block=due - 2, dfreq=3 << 40, drate=-(5 << 24), dcode=2100,
                   visible_block=due - 3),
        Correction(seq=2, run=run, block=due, dfreq=-(7 << 39), drate=9 << 26, dcode=-3300,
                   visible_block=due + 1),
        Correction(seq=3, run=run, block=due + 1, dfreq=5 << 38, drate=-(3 << 25), dcode=700,
                   visible_block=due),
    ]
    if replacement is not None:
        case.schedule.corrections.append(
            Correction(seq=4, run=run, block=due + 2, dfreq=11 << 37, drate=-(1 << 27), dcode=-950,
                       visible_block=due + 2 if replacement == "before" else due + 3))
    # measurement epochs at b, b + 2 and b + 4, so their snapshots carry the flags
    case.epochs = [(60 + number, scale * (BLOCK * (due + 2 * number) + 200 + 100 * number))
                   for number in range(3)]
    first, late, other = case.schedule.corrections[:3]
    if replacement is None:
        return [("ignored", due), ("exact", due + 2, late), ("late", {due + 2}),
                ("exact", due - 2, first), ("exact", due + 1, other), ("ignored", due + 4)]
    if replacement == "before":
        return [("ignored", due), ("exact", due + 2, case.schedule.corrections[3]), ("late", set()),
                ("exact", due - 2, first), ("exact", due + 1, other), ("ignored", due + 4)]
    return [("ignored", due), ("exact", due + 2, late), ("exact", due + 4, case.schedule.corrections[3]),
            ("late", {due + 2, due + 4}), ("exact", due - 2, first), ("exact", due + 1, other)]


def late_correction_case(name, band, replacement):
    rng = np.random.default_rng(24)
    if band == BAND_L1:
        start = 350000
        case = base_case(name, BAND_L1, codes.random_code(150, rng), 24, start, 16, doppler=1640.0,
                         rate=0.4, channel_id=2, spacing=(3, 7))
    else:
        start = 2050000
        case = base_case(name, BAND_L5, codes.random_code(1023, rng), 25, start, 16,
                         doppler=-2310.0, rate=-0.5, channel_id=27, spacing=(1, 4))
    corners = late_correction(case, replacement)
    return case, corners


def case_late_correction_kept():
    case, corners = late_correction_case("late_correction_kept", BAND_L1, None)
    case.description = """A random 150-chip code, three blocks a period. A correction due at
    block first+5 is written after the lookup of that block and never replaced. It is
    applied late at first+7, and the entry of its parity applied at first+3 is not
    taken again at first+5."""
    return case, corners


def case_late_correction_replaced():
    case, corners = late_correction_case("late_correction_replaced", BAND_L1, "before")
    case.description = """The late correction of late_correction_kept, replaced by the next
    entry of its parity (due first+7) before the lookup of first+7. The late one is
    never applied and the new one is applied on time at first+7."""
    return case, corners


def case_late_correction_replaced_late():
    case, corners = late_correction_case("late_correction_replaced_late", BAND_L1, "after")
    case.description = """The late correction of late_correction_kept, whose replacement
    (due first+7) is written after the lookup of first+7. The late one is applied at
    first+7 and the replacement, itself late, at first+9."""
    return case, corners


def case_late_correction_kept_l5():
    case, corners = late_correction_case("late_correction_kept_l5", BAND_L5, None)
    case.description = """late_correction_kept on an L5 channel with a random 1023-chip code, four
    blocks a period."""
    return case, corners


def case_late_correction_replaced_l5():
    case, corners = late_correction_case("late_correction_replaced_l5", BAND_L5, "before")
    case.description = """late_correction_replaced on an L5 channel with a random 1023-chip code."""
    return case, corners


def case_late_correction_replaced_late_l5():
    case, corners = late_correction_case("late_correction_replaced_late_l5", BAND_L5, "after")
    case.description = """late_correction_replaced_late on an L5 channel with a random 1023-chip
    code."""
    return case, corners


def seq_parity(case, late):
    """An entry that repeats the SEQ last applied from its parity, 256 entries later.

    SEQ goes up by one for every entry the loop writes, whichever parity. The
    first entry of the run (SEQ 1) is of one parity, the next 255 (SEQ 2 to 255,
    then 0) are of the other, so the next entry of the first parity has SEQ 1
    again with a later due block. It is written before the lookup of its due
    block b, or after it when late is set, and is then applied at b + 2.
    """
    start = case.first_block
    run = case.schedule.run
    first, repeat = start + 3, start + 5
    scale = 2 if case.target.band == BAND_L1 else 1
    corrections = [Correction(seq=1, run=run, block=first, dfreq=3 << 40, drate=-(5 << 24), dcode=2100,
                              visible_block=first - 1)]

    # The other parity's 255 entries are written back to back before its lookup
    # of block first + 1, so the lane sees only the last one (SEQ 0). They stand
    # for the corrections of the 500 or so blocks a loop would take, and their
    # due blocks go up by two as the loop's would.
    others = 255
    for number in range(others):
        corrections.append(Correction(seq=wrap(2 + number, 8), run=run,
                                      block=first + 1 - 2 * (others - 1 - number),
                                      dfreq=(-1) ** number * ((number + 1) << 30), drate=(number + 1) << 20,
                                      dcode=-(number + 1), visible_block=first))

    # SEQ 1 again, then the entries that follow it in the loop's order
    visible = repeat + 1 if late else repeat - 1
    corrections += [
        Correction(seq=1, run=run, block=repeat, dfreq=-(7 << 39), drate=9 << 26, dcode=-3300,
                   visible_block=visible),
        Correction(seq=2, run=run, block=repeat + 1, dfreq=5 << 38, drate=-(3 << 25), dcode=700,
                   visible_block=max(visible, repeat)),
        Correction(seq=3, run=run, block=repeat + 3, dfreq=-(11 << 37), drate=1 << 27, dcode=-950,
                   visible_block=repeat + 2),
        Correction(seq=4, run=run, block=repeat + 6, dfreq=13 << 36, drate=-(7 << 22), dcode=420,
                   visible_block=repeat + 5),
    ]
    case.schedule.corrections = corrections

    # measurement epochs at b, b + 2 and b + 4, so their snapshots carry the flags
    case.epochs = [(80 + number, scale * (BLOCK * (repeat + 2 * number) + 300 + 100 * number))
                   for number in range(3)]
    again, other, later, last = corrections[-4:]
    corners = [("loop_seq", corrections), ("same_seq", corrections[0], again),
               ("exact", first, corrections[0]), ("exact", first + 1, corrections[others]),
               ("exact", repeat + 1, other), ("exact", repeat + 3, later), ("exact", repeat + 6, last),
               ("ignored", repeat + 4), ("ignored", repeat + 5)]
    if late:
        return corners + [("ignored", repeat), ("exact", repeat + 2, again), ("late", {repeat + 2})]
    return corners + [("exact", repeat, again), ("ignored", repeat + 2), ("late", set())]


def seq_parity_case(name, band, late):
    rng = np.random.default_rng(26)
    if band == BAND_L1:
        start = 360000
        case = base_case(name, BAND_L1, codes.random_code(150, rng), 26, start, 16, doppler=-1180.0,
                         rate=0.3, channel_id=16, spacing=(2, 5))
    else:
        # an odd START block, so the repeated SEQ is of even due blocks here and of odd ones on L1
        start = 2060001
        case = base_case(name, BAND_L5, codes.random_code(1023, rng), 27, start, 16,
                         doppler=1960.0, rate=-0.2, channel_id=33, spacing=(1, 3))
    corners = seq_parity(case, late)
    return case, corners


def case_correction_seq_parity():
    case, corners = seq_parity_case("correction_seq_parity", BAND_L1, False)
    case.description = """A random 150-chip code, three blocks a period. The first correction of
    the run (SEQ 1) is applied at first+3, then 255 entries of the other parity
    (SEQ 2 to 255 and 0), of which the lane sees the last at first+4. The next entry
    of the first parity has SEQ 1 again and is due at first+5. It is written before
    the lookup of first+5, is applied there, and is not taken again at first+7."""
    return case, corners


def case_correction_seq_parity_l5():
    case, corners = seq_parity_case("correction_seq_parity_l5", BAND_L5, False)
    case.description = """correction_seq_parity on an L5 channel with a random 1023-chip code, four
    blocks a period, started at an odd block."""
    return case, corners


def case_correction_seq_parity_late():
    case, corners = seq_parity_case("correction_seq_parity_late", BAND_L1, True)
    case.description = """correction_seq_parity with the entry of repeated SEQ written after the
    lookup of first+5. The entry applied at first+3 is still in the table at that
    lookup and is not taken again. The new entry is applied late at first+7 and
    flagged LATE_CORR."""
    return case, corners


def case_correction_seq_parity_late_l5():
    case, corners = seq_parity_case("correction_seq_parity_late_l5", BAND_L5, True)
    case.description = """correction_seq_parity_late on an L5 channel with a random 1023-chip code,
    started at an odd block."""
    return case, corners


CASES = {
    "epoch_block_edges": case_epoch_block_edges,
    "dump_across_blocks": case_dump_across_blocks,
    "doppler_zero_wrap": case_doppler_zero_wrap,
    "switch_epoch_measure": case_switch_epoch_measure,
    "correction_k2": case_correction_k2,
    "stale_correction": case_stale_correction,
    "invalid_block": case_invalid_block,
    "correction_edges": case_correction_edges,
    "correction_edges_l5": case_correction_edges_l5,
    "offset_epoch_corrections": case_offset_epoch_corrections,
    "offset_epoch_corrections_l5": case_offset_epoch_corrections_l5,
    "correction_consecutive": case_correction_consecutive,
    "correction_consecutive_l5": case_correction_consecutive_l5,
    "late_correction_kept": case_late_correction_kept,
    "late_correction_replaced": case_late_correction_replaced,
    "late_correction_replaced_late": case_late_correction_replaced_late,
    "late_correction_kept_l5": case_late_correction_kept_l5,
    "late_correction_replaced_l5": case_late_correction_replaced_l5,
    "late_correction_replaced_late_l5": case_late_correction_replaced_late_l5,
    "correction_seq_parity": case_correction_seq_parity,
    "correction_seq_parity_l5": case_correction_seq_parity_l5,
    "correction_seq_parity_late": case_correction_seq_parity_late,
    "correction_seq_parity_late_l5": case_correction_seq_parity_late_l5,
}


def check_corners(case, corners, channel, dumps):
    """Each case must really contain the corner it is named for."""
    errors = []
    epoch_samples = {dump.index for dump in dumps}
    for kind, value, *rest in corners:
        if kind == "epoch" and value not in epoch_samples:
            errors.append(f"no code epoch at {value}")
        if kind == "sign":
            before, _ = channel.state_at(value - 1)
            after, _ = channel.state_at(value)
            if not (before.freq >= 0 > after.freq):
                errors.append(f"Doppler does not cross zero into {value}")
        if kind == "switch":
            state, _ = channel.state_at(value)
            if state.freq_p != signed(case.schedule.segments[0].freq, 64):
                errors.append(f"segment not loaded at {value}")
        if kind == "moving":
            # F_o grows by R_o >>> 8 a sample, so successive dumps report different F_o
            if len({dump.freq_o for dump in dumps}) < len(dumps) or len(dumps) < 2:
                errors.append("F_o does not move between dumps")
        if kind in ("applied", "ignored"):
            before = channel.block_states[value]
            after, _ = channel.state_at(BLOCK * value)
            changed = ((after.freq_o, after.rate_o, after.code_dll) !=
                       (before.freq_o, before.rate_o, before.code_dll))
            if changed != (kind == "applied"):
                errors.append(f"correction at block {value} {'not ' if kind == 'applied' else ''}applied")
        if kind == "exact":
            # the offset part moves at the block start by exactly this entry
            entry = rest[0]
            before = channel.block_states[value]
            after, _ = channel.state_at(BLOCK * value)
            moved = (signed(after.freq_o - before.freq_o, 64), signed(after.rate_o - before.rate_o, 64),
                     signed(after.code_dll - before.code_dll, 32))
            wanted = (signed(entry.dfreq, 64), signed(entry.drate, DEFS["CORR_DRATE_W"]),
                      signed(entry.dcode, 32))
            if moved != wanted:
                errors.append(f"block {value} does not apply exactly the entry of SEQ {entry.seq}")
        if kind == "loop_seq":
            # every entry one SEQ up on the one written before it, as the loop counts
            steps = {wrap(later.seq - earlier.seq, 8) for earlier, later in zip(value, value[1:])}
            if value[0].seq != 1 or steps != {1}:
                errors.append("SEQ does not count up by one from 1 in the order written")
        if kind == "same_seq":
            # the same SEQ and parity, with no entry of that parity written between them
            entries = case.schedule.corrections
            between = entries[entries.index(value) + 1:entries.index(rest[0])]
            if (rest[0].seq != value.seq or (rest[0].block - value.block) & 1 or
                    rest[0].block == value.block or
                    any((entry.block - value.block) & 1 == 0 for entry in between)):
                errors.append(f"the entry due at {rest[0].block} does not repeat the SEQ of the one "
                              f"due at {value.block} after entries of the other parity alone")
        if kind == "late" and set(channel.late_corrections) != value:
            errors.append(f"late corrections at {sorted(channel.late_corrections)}, "
                          f"expected {sorted(value)}")
    return errors


def write_cases(folder, names=None):
    failures = 0
    for name in names or CASES:
        case, corners = CASES[name]()
        dumps, snaps = case.write(os.path.join(folder, name))
        channel = case.channel()
        errors = check_corners(case, corners, channel, dumps)
        status = "ok" if not errors else "; ".join(errors)
        print(f"{name}: {len(dumps)} dumps, {len(snaps)} snapshots, {status}")
        failures += bool(errors)
    return failures
