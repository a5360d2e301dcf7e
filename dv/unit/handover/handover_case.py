#!/usr/bin/env python3
"""Handover cases: seed, segments and the model's expected states."""
import argparse
import os
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import numpy as np  # noqa: E402

from cpg_model.nco import (  # noqa: E402
    BAND_L1, BAND_L5, BLOCK, Channel, NcoState, Schedule, Segment, Target, code_rate,
    signed, wrap)
from cpg_model.defs import DEFS  # noqa: E402
import cpg_model.nco as nco_model  # noqa: E402

# The engine arms with a zero noise seed, so the model's per-block LFSR steps
# are skipped; they cost half the run time of the long cases.
nco_model.lfsr_state_after = lambda seed, count: 0

ONE_CHIP = 1 << 40
# The end block depends on how far the stream moves during the handover, so
# states are written for this many blocks from the current block plus two
CANDIDATES = 40

BANDS = {
    BAND_L1: dict(rate=20.46e6, count_per_sample=2, kaid=178492147, g_nom=54975581389,
                  length=1023, sec_length=0, decimation=10),
    BAND_L5: dict(rate=40.92e6, count_per_sample=1, kaid=2390242669, g_nom=1 << 38,
                  length=10230, sec_length=20, decimation=2),
}

# name: band, channel, blocks from S to the current block, segment length in ms,
# prediction error of the channel's segments in Hz, peak (h, d, r), table holds it
CASES = {
    "4s_l1": dict(band=BAND_L1, channel=5, span=80000, seg_ms=1.0, error=0.0,
                  peak=(311, 11, 3), seed=11),
    "switch_error": dict(band=BAND_L1, channel=17, span=300, seg_ms=3.7, error=180.0,
                         peak=(77, 2, 0), seed=12, early_segments=3),
    "l5": dict(band=BAND_L5, channel=30, span=20000, seg_ms=1.0, error=-40.0,
               peak=(480, 14, 1), seed=13),
    "time_break": dict(band=BAND_L1, channel=2, span=6000, seg_ms=1.0, error=25.0,
                       peak=(5, 8, 2), seed=14),
    "refused": dict(band=BAND_L1, channel=9, span=200, seg_ms=2.0, error=0.0,
                    peak=(100, 7, 2), seed=15),
    # a second switch in the block of another one, applied at the next block start
    "late": dict(band=BAND_L1, channel=0, span=500, seg_ms=2.5, error=60.0,
                 peak=(0, 15, 3), seed=16, crowded=4),
    # the ring ends before the current block, so the engine stops waiting
    "ring_end": dict(band=BAND_L5, channel=24, span=900, seg_ms=4.0, error=-10.0,
                     peak=(511, 0, 0), seed=17, ring_blocks=400),
}

REASON_SEG_LATE = 9
REASON_SEG_WAIT = 10


def truth(band, rng):
    """Doppler (Hz), rate (Hz/s) and jerk (Hz/s^2) of a lunar-distance pass."""
    return dict(freq=rng.uniform(-40e3, 40e3), rate=rng.uniform(-60.0, 60.0),
                jerk=rng.uniform(-0.05, 0.05), code=int(rng.integers(-3000, 3000)))


def nco_words(band, motion, seconds, error):
    """Prediction part at a time, in the NCO formats."""
    fs = BANDS[band]["rate"]
    freq = motion["freq"] + error + motion["rate"] * seconds + 0.5 * motion["jerk"] * seconds ** 2
    rate = motion["rate"] + motion["jerk"] * seconds
    return dict(
        freq=wrap(int(round(freq / fs * 2.0 ** 64)), 64),
        rate=wrap(int(round(rate / fs ** 2 * 2.0 ** 72)), 64),
        jerk=wrap(int(round(motion["jerk"] / fs ** 3 * BLOCK * 2.0 ** 72)), 32),
        code=wrap(motion["code"], 32),
    )


def build(name):
    spec = CASES[name]
    rng = np.random.default_rng(spec["seed"])
    band = spec["band"]
    info = BANDS[band]
    motion = truth(band, rng)
    fs = info["rate"]
    per_sample = info["count_per_sample"]

    current = int(rng.integers(2_000_000, 3_000_000))
    start = current - spec["span"]
    stream_index = BLOCK * current + int(rng.integers(0, BLOCK))

    target = Target(band=band, code=np.zeros(info["length"], dtype=np.int64),
                    secondary=(np.zeros(info["sec_length"], dtype=np.int64)
                               if info["sec_length"] else None),
                    k_aid=info["kaid"], g_nom=info["g_nom"])

    # slot state at S and the search record
    slot = nco_words(band, motion, 0.0, 0.0)
    slot_freq_o = wrap(int(rng.integers(-(1 << 40), 1 << 40)), 64)
    slot_rate_o = wrap(int(rng.integers(-(1 << 30), 1 << 30)), 64)
    bin_spacing = int(round(1000.0 / 16 / fs * 2.0 ** 48)) & 0xFFFFFFFF
    rate_step = int(round(-8.0 / fs ** 2 * 2.0 ** 72))
    period = int(rng.integers(0, 1 << 32))
    chip = int(rng.integers(0, info["length"]))
    frac = int(rng.integers(0, ONE_CHIP))
    sec_index = int(rng.integers(0, max(info["sec_length"], 1)))
    if name == "switch_error":
        chip, frac = 3, 12345
    hypothesis, bin_index, rate_index = spec["peak"]
    result = int(rng.integers(0, 1 << 16))

    words = [0] * 32
    words[0] = result | (0 << 16) | (band << 21) | (5 << 24)
    words[1] = start & 0xFFFFFFFF
    words[2] = 3 | (sec_index << 16)
    words[4] = bin_spacing
    words[5] = rate_step & 0xFFFFFFFF
    words[7], words[8] = slot_freq_o & 0xFFFFFFFF, slot_freq_o >> 32
    words[9], words[10] = slot_rate_o & 0xFFFFFFFF, slot_rate_o >> 32
    words[11], words[12] = slot["freq"] & 0xFFFFFFFF, slot["freq"] >> 32
    words[13], words[14] = slot["rate"] & 0xFFFFFFFF, slot["rate"] >> 32
    words[15], words[16] = slot["jerk"], slot["code"]
    words[17] = frac & 0xFFFFFFFF
    words[18] = (frac >> 32) | (chip << 8)
    words[19] = period
    peak_field = hypothesis | (bin_index << 9) | (rate_index << 13)
    seed = 0
    for index in range(20):
        seed |= words[index] << (32 * index)
    seed |= 0x1234 << 640
    seed |= (peak_field | (2 << 16)) << 672

    # channel state at S
    slot_state = NcoState(freq_p=signed(slot["freq"], 64), freq_o=signed(slot_freq_o, 64),
                          code_seg=signed(slot["code"], 32))
    slot_rate = code_rate(slot_state, target)
    delay = hypothesis * info["decimation"] * slot_rate
    position = chip * ONE_CHIP + frac - delay
    if position < 0:
        position += info["length"] * ONE_CHIP
        period = wrap(period - 1, 32)
        if info["sec_length"]:
            sec_index = (sec_index - 1) % info["sec_length"]
    assert position >= 0
    state = NcoState(
        phase=0,
        freq_p=signed(slot["freq"], 64),
        freq_o=signed(slot_freq_o + ((bin_index - 8) * bin_spacing << 16), 64),
        rate_p=signed(slot["rate"], 64),
        rate_o=signed(slot_rate_o + (rate_index - 2) * signed(rate_step, 32), 64),
        jerk=signed(slot["jerk"], 32),
        code_seg=signed(slot["code"], 32),
        code_dll=0,
        period=period,
        chip=position >> 40,
        frac=position & (ONE_CHIP - 1),
        sec_index=sec_index,
        pn=0,
    )

    # channel segments: some switching before S, then every seg_ms from the first
    seg_counts = int(round(spec["seg_ms"] * 1e-3 * fs)) * per_sample
    seg_counts += seg_counts % 2
    first_count = BLOCK * start * per_sample - spec.get("early_segments", 1) * seg_counts
    first_count += 2 * int(rng.integers(1, 300))
    last_count = BLOCK * (current + CANDIDATES + 8) * per_sample + 2 * seg_counts
    if "ring_blocks" in spec:
        last_count = BLOCK * (start + spec["ring_blocks"]) * per_sample
    segments = []
    count = first_count
    while count < last_count:
        seconds = (count / per_sample - BLOCK * start) / fs
        words_now = nco_words(band, motion, seconds, spec["error"])
        segments.append(Segment(start=count, freq=words_now["freq"], rate=words_now["rate"],
                                jerk=words_now["jerk"], code=words_now["code"]))
        count += seg_counts
    reason = 0
    if "crowded" in spec:
        # 200 samples after switch number crowded, in the same block
        position = spec["crowded"]
        while (segments[position].start // per_sample) % BLOCK >= BLOCK - 200:
            position += 1
        crowded = segments[position]
        sample = crowded.start // per_sample
        extra = Segment(start=crowded.start + 200 * per_sample, freq=wrap(crowded.freq + (1 << 50), 64),
                        rate=crowded.rate, jerk=crowded.jerk, code=wrap(crowded.code + 7, 32),
                        held_block=sample // BLOCK + 1)
        segments.insert(position + 1, extra)
        reason = REASON_SEG_LATE
    if "ring_blocks" in spec:
        reason = REASON_SEG_WAIT

    # step with the model, keeping the candidate blocks only
    first = current + 2
    channel = Channel(target, Schedule(start_block=start, state=state, segments=segments))
    channel.begin()
    expected = []
    while channel.next_block <= first + CANDIDATES:
        block = channel.next_block
        channel.extend()
        if block >= first:
            entry = channel.block_states[block]
            entry.rate_p = signed(entry.rate_p + entry.jerk, 64)
            entry.pn = 0
            expected.append(entry.pack())
            assert entry.freq_o == signed(state.freq_o + (block - start) * BLOCK
                                          * (state.rate_o >> 8), 64)
        channel.block_states.pop(block, None)
        channel.forget(BLOCK * block)
    tcfg = DEFS.pack("TCFG", code_len=info["length"], sec_len=info["sec_length"], band=band,
                     kaid=info["kaid"], code_nom=info["g_nom"])
    return dict(channel=spec["channel"], band=band, result=result, stream_index=stream_index,
                reason=reason,
                seed=seed, tcfg=tcfg, segments=segments, first=first, expected=expected)


def write(case, path):
    with open(path, "w") as out:
        out.write("%x %x %x %x %x\n" % (case["channel"], case["band"], case["result"],
                                        case["stream_index"], case["reason"]))
        out.write("%0256x\n" % case["seed"])
        out.write("%032x\n" % case["tcfg"])
        out.write("%x\n" % len(case["segments"]))
        for segment in case["segments"]:
            out.write("%064x\n" % segment.pack())
        out.write("%x %x\n" % (case["first"], len(case["expected"])))
        for word in case["expected"]:
            out.write("%0148x\n" % word)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case", choices=sorted(CASES))
    parser.add_argument("out")
    args = parser.parse_args()
    write(build(args.case), args.out)


if __name__ == "__main__":
    main()
