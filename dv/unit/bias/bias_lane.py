#!/usr/bin/env python3
"""The zero-Doppler delay sweep of bias_zero_doppler, run on the correlator lanes."""
import argparse
import json
import math
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
sys.path.insert(0, HERE)

from bias_zero_doppler import (BAND_NAMES, LIMIT, START_BLOCK, discriminator, make_satellite,  # noqa: E402
                               settle, sweep_options, tracking_samples, zero_crossing)
from cpg_model import codes  # noqa: E402
from cpg_model.defs import DEFS  # noqa: E402
from cpg_model.lane import Dump, correlate  # noqa: E402
from cpg_model.nco import BAND_L1, BAND_L5, BLOCK, Channel, Schedule, Target  # noqa: E402
from cpg_model.signal import CHIP_RATE, TRACK_RATE, aiding_ratio, nominal_code_rate, truth_state  # noqa: E402
from cpg_model.topcase import SPACING  # noqa: E402

BANDS = {"l1": BAND_L1, "l5": BAND_L5}
FIRST_BLOCK = 40
# samples between a dump's epoch and the turn that sends it
LAG = 31
LANES = {BAND_L1: (0, 1), BAND_L5: (2, 3)}
LANE_CHANNELS = {BAND_L1: (range(0, 12), range(12, 24)), BAND_L5: (range(24, 30), range(30, 36))}

# Core cycles per tracking sample. A lane needs about 1,050 cycles per channel
# and block, so 10 L1 channels need 11 and 6 L5 channels need 7.
SAMPLE_CYCLES = {BAND_L1: 11, BAND_L5: 7}

# the trailing blocks let the lanes finish the last modelled block
TAIL_BLOCKS = 2


def offset_groups(reach, capacity):
    """Replica offsets split into overlapping groups that each fit the band's channels."""
    offsets = list(range(-reach, reach + 1))
    if len(offsets) <= capacity:
        return [offsets]
    count = math.ceil(len(offsets) / capacity)
    starts = [round(number * (len(offsets) - capacity) / (count - 1)) for number in range(count)]
    return [offsets[start:start + capacity] for start in starts]


def lane_order(band):
    """Channels taken from the band's lanes in turn, so the lanes stay balanced."""
    first, second = (list(channels) for channels in LANE_CHANNELS[band])
    order = []
    for number in range(max(len(first), len(second))):
        order += [lanes[number] for lanes in (first, second) if number < len(lanes)]
    return order


def plan(band, arguments):
    """Segments in stream order: true delay step, first block and channel -> replica offset.

    The lanes see one sample stream, so we give every true delay a segment of
    it and start each channel again at the segment's first block on one replica
    offset. L5 has fewer channels than offsets, so there a delay gets two
    segments with overlapping offsets, which must give equal results.
    """
    count = int(TRACK_RATE[band] * arguments.ms / 1000)
    blocks = -(-count // BLOCK) + 1
    channels = lane_order(band)
    segments = []
    for step in range(arguments.steps):
        for group in offset_groups(arguments.reach, len(channels)):
            block = FIRST_BLOCK + len(segments) * blocks
            segments.append(dict(step=step, block=block, run=len(segments) + 1,
                                 offsets={channel: offset for channel, offset in zip(channels, group)}))
    return count, blocks, segments


def replica_state(band, replica_step, arguments, pn):
    """START state of a replica offset: the truth of that delay, as bias_zero_doppler starts it."""
    satellite = make_satellite(band, (replica_step + arguments.shift) / arguments.steps, 0.0, arguments.cn0)
    state = truth_state(satellite, BLOCK * START_BLOCK, aiding_ratio(band), nominal_code_rate(band))
    state.pn = pn
    return satellite, state


def write_case(band, arguments):
    count, blocks, segments = plan(band, arguments)
    near, far = SPACING[band]
    k_aid, g_nom = aiding_ratio(band), nominal_code_rate(band)
    total = len(segments) * blocks
    stream_i = np.zeros(total * BLOCK, dtype=np.int64)
    stream_q = np.zeros(total * BLOCK, dtype=np.int64)
    lines = [f"case bias_{arguments.band}", f"band {band}", f"first_block {FIRST_BLOCK}",
             f"blocks {total + TAIL_BLOCKS}", f"last_block {FIRST_BLOCK + total - 1}",
             f"sample_cycles {SAMPLE_CYCLES[band]}", "lanes " + " ".join(str(lane) for lane in LANES[band]),
             "budget 0", "expect_overrun 0", "count_late_corr 0", "count_seg_late 0"]

    # targets: the same code on every channel
    code = make_satellite(band, 0.0, 0.0, arguments.cn0).code
    used = sorted({channel for segment in segments for channel in segment["offsets"]})
    for channel in used:
        tcfg = DEFS.pack("TCFG", code_len=len(code), sec_len=0, boc=0, band=band, kaid=k_aid, code_nom=g_nom)
        lines.append(f"tcfg {channel} {tcfg:032x}")
        lines.append(f"spacing {channel} {near} {far}")
        for number, word in enumerate(codes.pack_words(code, DEFS["CODE_WORDS_PRIMARY"])):
            if word:
                lines.append(f"code {channel} 0 {number} {word:016x}")

    # samples, START commands and the dumps each segment must give
    samples = {}
    commands = {channel: [] for channel in used}
    dumps = {channel: [] for channel in used}
    for segment in segments:
        step = segment["step"]
        first = BLOCK * segment["block"]
        following = first + BLOCK * blocks
        if step not in samples:
            satellite = make_satellite(band, (step + arguments.shift) / arguments.steps, 0.0, arguments.cn0)
            samples[step] = tracking_samples(satellite, BLOCK * START_BLOCK, count, arguments.window,
                                             arguments.seed)
        place = first - BLOCK * FIRST_BLOCK
        stream_i[place:place + count], stream_q[place:place + count] = samples[step]
        segment_i = stream_i[place:place + BLOCK * blocks]
        segment_q = stream_q[place:place + BLOCK * blocks]
        for channel, offset in segment["offsets"].items():
            satellite, state = replica_state(band, step + offset, arguments, channel + 1)
            target = Target(band=band, code=satellite.code, k_aid=k_aid, g_nom=g_nom)
            schedule = Schedule(start_block=segment["block"], state=state, run=segment["run"])
            replica = Channel(target, schedule)
            replica.integrate(following + far + BLOCK)
            word = DEFS.pack("CMD", seq=segment["run"], run=segment["run"], kind=DEFS["CMD_START"],
                             block=segment["block"], state=state.pack())
            visible = segment["block"] - 1 if segment["block"] > FIRST_BLOCK else FIRST_BLOCK
            commands[channel].append((visible, word, segment["run"]))
            # the next START drops a dump that has not left by then
            for dump in correlate(replica, segment_i, segment_q, first, (near, far), channel,
                                  segment["run"], last=following):
                if (dump.index + LAG) >> 10 >= following >> 10:
                    continue
                if dump.index > first + count:
                    raise SystemExit(f"segment {segment['run']}: a dump past the samples, "
                                     "make the segments longer")
                dumps[channel].append(dump.pack())

    for channel in used:
        for visible, word, _ in commands[channel]:
            lines.append(f"mbox {channel} {visible} {word:0160x}")
        run = commands[channel][-1][2]
        lines.append(f"status {channel} 1 {run} {run} 0")
        for word in dumps[channel]:
            lines.append(f"dump {channel} {word:0148x}")

    folder = arguments.out
    os.makedirs(folder, exist_ok=True)
    sample_path = os.path.abspath(os.path.join(folder, "samples.hex"))
    words = ((stream_i & 63) << 6) | (stream_q & 63)
    with open(sample_path, "w") as handle:
        handle.write("\n".join(format(int(word), "03x") for word in words) + "\n")
    lines.append(f"sample_file {sample_path}")
    lines.append("end")
    with open(os.path.join(folder, "case.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")

    # the model's own sweep, as bias_zero_doppler runs it
    model = settle(band, 0.0, False, arguments)
    with open(os.path.join(folder, "sweep.json"), "w") as handle:
        json.dump(dict(band=band, count=count, segments=segments, model=model), handle, indent=1)
    print(f"bias lane: {BAND_NAMES[band]}: {len(segments)} segments of {blocks} blocks, "
          f"{sum(len(words) for words in dumps.values())} dumps expected")
    return 0


def read_dumps(path):
    """Dumps the lanes sent, one 'channel word' line each."""
    width = 2 * DEFS["ACC_W"]
    result = []
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if len(fields) != 2:
                continue
            word = int(fields[1], 16)
            accumulators = DEFS.unpack("DUMP", word, "acc")
            sums = []
            for tap in range(DEFS["NUM_TAPS"]):
                pair = accumulators >> (width * tap)
                sums.append(tuple(signed_field(pair >> shift, DEFS["ACC_W"]) for shift in (0, DEFS["ACC_W"])))
            result.append(Dump(channel=DEFS.unpack("DUMP", word, "channel"), run=DEFS.unpack("DUMP", word, "run"),
                               period=DEFS.unpack("DUMP", word, "period"),
                               index=DEFS.unpack("DUMP", word, "epoch_index"), sums=sums,
                               flags=DEFS.unpack("DUMP", word, "flags")))
    return result


def signed_field(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def figures(errors):
    return max(abs(error) for error in errors), float(np.mean(errors))


def check(band, arguments):
    with open(os.path.join(arguments.out, "sweep.json")) as handle:
        sweep = json.load(handle)
    count = sweep["count"]
    per_sample = CHIP_RATE[band] / TRACK_RATE[band]
    by_run = {}
    for dump in read_dumps(arguments.dumps):
        by_run.setdefault(dump.run, {}).setdefault(dump.channel, []).append(dump)

    failures = 0
    curves = {step: {} for step in range(arguments.steps)}
    for segment in sweep["segments"]:
        first = BLOCK * segment["block"]
        sent = by_run.get(segment["run"], {})
        for channel, offset in segment["offsets"].items():
            inside = [dump for dump in sent.get(int(channel), []) if dump.index <= first + count]
            value = discriminator(inside)
            known = curves[segment["step"]].get(offset)
            if known is not None and known != value:
                print(f"bias lane: delay step {segment['step']} offset {offset}: channel {channel} "
                      f"gives {value}, another channel {known}")
                failures += 1
            curves[segment["step"]][offset] = value

    errors = []
    for step in range(arguments.steps):
        offsets = sorted(curves[step])
        crossing = zero_crossing([offset / arguments.steps for offset in offsets],
                                 [curves[step][offset] for offset in offsets])
        errors.append(None if crossing is None else crossing * per_sample)
    name = BAND_NAMES[band]
    print(f"bias lane: {name} RTL: " + " ".join("none" if error is None else f"{error:+.4f}" for error in errors))
    print(f"bias lane: {name} model: " + " ".join(f"{error:+.4f}" for error in sweep["model"]))
    if any(error is None for error in errors):
        print(f"bias lane: {name}: no zero crossing within reach")
        return 1
    worst, mean = figures(errors)
    model_worst, model_mean = figures(sweep["model"])
    differ = sum(abs(mine - theirs) > 1e-12 for mine, theirs in zip(errors, sweep["model"]))
    if differ:
        print(f"bias lane: {name}: {differ} crossings differ from the model's")
        failures += 1
    if worst >= LIMIT:
        failures += 1
    print(f"bias lane: {name} 0 Hz: RTL worst {worst:.4f} chip, mean {mean:+.4f} chip; "
          f"model worst {model_worst:.4f} chip, mean {model_mean:+.4f} chip; limit {LIMIT} chip, "
          f"{'pass' if not failures else 'FAIL'}")
    return 1 if failures else 0


def main():
    parser = sweep_options(argparse.ArgumentParser(description=__doc__.splitlines()[0]))
    parser.add_argument("action", choices=("write", "check"))
    parser.add_argument("--band", choices=sorted(BANDS), required=True)
    parser.add_argument("--out", required=True, help="folder of the case and the sweep plan")
    parser.add_argument("--dumps", help="dumps the lanes sent (check)")
    arguments = parser.parse_args()
    band = BANDS[arguments.band]
    if arguments.action == "write":
        return write_case(band, arguments)
    if not arguments.dumps:
        parser.error("check needs --dumps")
    return check(band, arguments)


if __name__ == "__main__":
    sys.exit(main())
