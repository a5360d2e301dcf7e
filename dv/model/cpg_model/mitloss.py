"""C/N0 loss, detection times and notch frequencies of the mitigation chain."""
import argparse
import copy
import math
import os
import sys
import time
from multiprocessing import Pool

import numpy as np

from . import mitigation
from .interference import PERIOD, BandScenario, Pulses, Tone
from .mitigation import ADAPT, FIXED, OFF, BandConfig, NotchConfig
from .signal import SAMPLE_RATE

BLOCK = {"L1": 1 << mitigation.BLOCK_LOG2["L1"], "L5": 1 << mitigation.BLOCK_LOG2["L5"]}
D_HIGH = (1 << 23) - 1
D_LOW = -(1 << 23)
X_HIGH = (1 << 15) - 1
X_LOW = -(1 << 15)


# Fast chain
#
# These follow mitigation.Chain only for what the figures need: every count
# present, no restart, one configuration from count 0 and the retune of M. The
# figures run and the check compare them with the model count by count.

def fast_blank(codes_i, codes_q, config):
    """Blanked and overload marks of every count, with the pulse and overload counts."""
    total = len(codes_i)
    blanked = np.zeros(total, dtype=bool)
    overload = np.zeros(total, dtype=bool)
    if not config.blank_en:
        return blanked, overload, 0, 0
    level_i = 2 * codes_i.astype(np.int64) + 1
    level_q = 2 * codes_q.astype(np.int64) + 1
    hit = level_i * level_i + level_q * level_q >= config.threshold
    hits = np.flatnonzero(hit)
    flags = hit.tobytes()
    barrier = 0
    pulses = overloads = 0
    index = 0
    while True:
        position = np.searchsorted(hits, index)
        if position == len(hits):
            break
        opening = int(hits[position])
        blanked[max(opening - config.pre, barrier):opening + 1] = True
        pulses += 1
        post = config.post
        run = 1
        index = opening + 1
        while index < total:
            if run >= config.max_run:
                overload[index] = True
                overloads += 1
                barrier = index
                index += 1
                release = 0
                while index < total:
                    release = 0 if flags[index] else release + 1
                    index += 1
                    if release >= config.release:
                        break
                break
            if flags[index]:
                post = config.post
            elif post > 0:
                post -= 1
            else:
                index += 1
                break
            blanked[index] = True
            run += 1
            index += 1
    return blanked, overload, pulses, overloads


def fast_notch(x_re, x_im, blanked, config, block, retune=None):
    """One integer stage: outputs, the applied state and z in use at every block start, and the
    block at which retune (blocks, M) put a new M in force, that many blocks after the stage was
    first applied, as software would with an APPLY."""
    total = len(x_re)
    mode = config.mode
    blocks = (total + block - 1) // block
    applied_blocks = np.zeros(blocks, dtype=bool)
    z_blocks = np.zeros(blocks, dtype=np.complex128)
    if mode == OFF:
        return list(x_re), list(x_im), applied_blocks, z_blocks, 0, None
    k = config.k
    half_k = 1 << (k - 1)
    shift = config.m - 6
    half_m = 1 << (shift - 1) if shift else 0
    switch = None
    adapt = mode == ADAPT
    on = config.detect_on << mitigation.DETECT_SHIFT
    off = config.detect_off << mitigation.DETECT_SHIFT
    z_re = zn_re = config.zp_re << mitigation.ZP_SHIFT
    z_im = zn_im = config.zp_im << mitigation.ZP_SHIFT
    d_re = d_im = 0
    applied = mode == FIXED
    refused = 0
    y_re = list(x_re)
    y_im = list(x_im)
    blank_flags = blanked.tobytes()
    one = mitigation.ZMAG_ONE
    half_z = 1 << 21
    for number in range(blocks):
        if number == switch:
            shift = retune[1] - 6
            half_m = 1 << (shift - 1) if shift else 0
        if adapt:
            magnitude = z_re * z_re + z_im * z_im
            if not applied and magnitude >= on:
                applied = True
            elif applied and magnitude < off:
                applied = False
        applied_blocks[number] = applied
        if retune is not None and applied and switch is None:
            switch = number + retune[0]
        z_blocks[number] = complex(z_re, z_im) / 2.0 ** 22
        for index in range(number * block, min(total, (number + 1) * block)):
            p_re = (z_re * d_re - z_im * d_im + half_z) >> 22
            p_im = (z_re * d_im + z_im * d_re + half_z) >> 22
            z_re = zn_re
            z_im = zn_im
            if blank_flags[index]:
                d_re = D_HIGH if p_re > D_HIGH else D_LOW if p_re < D_LOW else p_re
                d_im = D_HIGH if p_im > D_HIGH else D_LOW if p_im < D_LOW else p_im
                continue
            xr = x_re[index]
            xi = x_im[index]
            t_re = (p_re + half_k) >> k
            t_im = (p_im + half_k) >> k
            value = xr + p_re - t_re
            next_re = D_HIGH if value > D_HIGH else D_LOW if value < D_LOW else value
            value = xi + p_im - t_im
            next_im = D_HIGH if value > D_HIGH else D_LOW if value < D_LOW else value
            value = xr - t_re
            out_re = X_HIGH if value > X_HIGH else X_LOW if value < X_LOW else value
            value = xi - t_im
            out_im = X_HIGH if value > X_HIGH else X_LOW if value < X_LOW else value
            if adapt:
                e_re = out_re * d_re + out_im * d_im
                e_im = out_im * d_re - out_re * d_im
                zc_re = z_re + ((e_re + half_m) >> shift)
                zc_im = z_im + ((e_im + half_m) >> shift)
                if zc_re * zc_re + zc_im * zc_im <= one:
                    zn_re = zc_re
                    zn_im = zc_im
                else:
                    refused += 1
            d_re = next_re
            d_im = next_im
            if applied:
                y_re[index] = out_re
                y_im[index] = out_im
    return y_re, y_im, applied_blocks, z_blocks, refused, switch


def fast_notch_float(x_re, x_im, blanked, config, block, retune=None):
    """One stage as mitigation.FloatNotch, in the same operations and order."""
    total = len(x_re)
    mode = config.mode
    blocks = (total + block - 1) // block
    applied_blocks = np.zeros(blocks, dtype=bool)
    z_blocks = np.zeros(blocks, dtype=np.complex128)
    if mode == OFF:
        return list(x_re), list(x_im), applied_blocks, z_blocks, 0, None
    scale_k = 2.0 ** -config.k
    scale_m = 2.0 ** -config.m
    switch = None
    adapt = mode == ADAPT
    on = config.detect_on / 65536.0
    off = config.detect_off / 65536.0
    z = zn = complex(config.zp_re / 2.0 ** 14, config.zp_im / 2.0 ** 14)
    d = complex(0, 0)
    applied = mode == FIXED
    refused = 0
    y_re = list(x_re)
    y_im = list(x_im)
    blank_flags = blanked.tobytes()
    for number in range(blocks):
        if number == switch:
            scale_m = 2.0 ** -retune[1]
        if adapt:
            magnitude = z.real * z.real + z.imag * z.imag
            if not applied and magnitude >= on:
                applied = True
            elif applied and magnitude < off:
                applied = False
        applied_blocks[number] = applied
        if retune is not None and applied and switch is None:
            switch = number + retune[0]
        z_blocks[number] = z
        for index in range(number * block, min(total, (number + 1) * block)):
            p = z * d
            z = zn
            if blank_flags[index]:
                d = complex(p.real, p.imag)
                continue
            x = complex(x_re[index], x_im[index]) / 256.0
            t = p * scale_k
            d_next = x + p - t
            out = x - t
            if adapt:
                zc = z + out * d.conjugate() * scale_m
                if abs(zc) ** 2 <= 1.0:
                    zn = complex(zc.real, zc.imag)
                else:
                    refused += 1
            d = complex(d_next.real, d_next.imag)
            if applied:
                y_re[index] = out.real * 256.0
                y_im[index] = out.imag * 256.0
    return y_re, y_im, applied_blocks, z_blocks, refused, switch


def fast_requant(y_re, y_im, blanked, config, block, floating, switches=()):
    """Codes of every count and the gain in use at every block start. A block in switches starts
    a configuration, which drops the sums of the block before it."""
    total = len(y_re)
    dtype = np.float64 if floating else np.int64
    y_re = np.asarray(y_re, dtype=dtype)
    y_im = np.asarray(y_im, dtype=dtype)
    kept = ~blanked
    code_i = np.empty(total, dtype=np.int64)
    code_q = np.empty(total, dtype=np.int64)
    gains = []
    gain = config.gain
    summed = samples = 0
    for start in range(0, total, block):
        if start // block in switches:
            samples = summed = 0
        if config.req_auto and samples >= config.min_count:
            step = max(gain >> 5, 1)
            if 8 * summed > config.target * samples:
                gain = max(gain - step, 1)
            elif 8 * summed < config.target * samples:
                gain = min(gain + step, mitigation.GAIN_MAX)
        gains.append(gain)
        part = slice(start, min(total, start + block))
        if floating:
            raw_i = np.floor(y_re[part] * gain / 2.0 ** mitigation.REQ_SHIFT)
            raw_q = np.floor(y_im[part] * gain / 2.0 ** mitigation.REQ_SHIFT)
        else:
            raw_i = (y_re[part] * gain) >> mitigation.REQ_SHIFT
            raw_q = (y_im[part] * gain) >> mitigation.REQ_SHIFT
        code_i[part] = np.clip(raw_i, mitigation.CODE_MIN, mitigation.CODE_MAX)
        code_q[part] = np.clip(raw_q, mitigation.CODE_MIN, mitigation.CODE_MAX)
        mask = kept[part]
        summed = int(np.sum(np.abs(2 * code_i[part][mask] + 1) + np.abs(2 * code_q[part][mask] + 1)))
        samples = int(np.count_nonzero(mask))
    return code_i, code_q, np.array(gains)


def fast_chain(band, codes_i, codes_q, config, floating=False, retune=None):
    """The chain's output for input count n at index n, every count present from count 0."""
    block = BLOCK[band]
    if retune is not None and config.blank_en:
        raise ValueError("a retune clears the blanker, which the fast chain does not follow")
    blanked, overload, pulses, overloads = fast_blank(codes_i, codes_q, config)
    x_re = ((2 * codes_i.astype(np.int64) + 1) << 8).tolist()
    x_im = ((2 * codes_q.astype(np.int64) + 1) << 8).tolist()
    stage = fast_notch_float if floating else fast_notch
    applied = []
    zeros = []
    refused = []
    switches = []
    for notch in config.notch:
        x_re, x_im, stage_applied, stage_z, stage_refused, switch = stage(
            x_re, x_im, blanked, notch, block, retune if notch.mode == ADAPT else None)
        applied.append(stage_applied)
        zeros.append(stage_z)
        refused.append(stage_refused)
        switches.append(switch)
    code_i, code_q, gains = fast_requant(x_re, x_im, blanked, config, block, floating,
                                         {number for number in switches if number is not None})
    return dict(code_i=code_i, code_q=code_q, blanked=blanked, overload=overload, pulses=pulses,
                overloads=overloads, applied=applied, z=zeros, refused=refused, gains=gains,
                switches=switches)


def retune_applies(config, switches, retune, block):
    """The APPLY writes that put the retuned M of each stage in force at its switch block."""
    applies = []
    for number in sorted({item for item in switches if item is not None}):
        changed = copy.deepcopy(config)
        for stage, switch in enumerate(switches):
            if switch is not None and switch <= number:
                changed.notch[stage].m = retune[1]
        applies.append((number * block - block // 2, number, changed))
    return applies


def compare_with_model(band, codes_i, codes_q, config, floating, retune=None):
    """Differences between fast_chain and mitigation.run_chain, as readable lines."""
    chain_class = mitigation.FloatChain if floating else mitigation.Chain
    present = np.ones(len(codes_i), dtype=bool)
    fast = fast_chain(band, codes_i, codes_q, config, floating, retune)
    applies = retune_applies(config, fast["switches"], retune, BLOCK[band]) if retune else ()
    model = mitigation.run_chain(band, codes_i, codes_q, present, config=config, applies=applies,
                                 chain_class=chain_class)
    problems = []
    for name in ("code_i", "code_q", "blanked", "overload"):
        wrong = np.flatnonzero(model[name] != fast[name].astype(np.int64))
        if len(wrong):
            problems.append("%s differs at %d counts, first at count %d" % (name, len(wrong), wrong[0]))
    block = BLOCK[band]
    chain = model["chain"]
    if fast["pulses"] != chain.pulses or fast["overloads"] != chain.overloads:
        problems.append("pulses or overloads differ")
    for stage, notch in enumerate(chain.notches):
        summary_bit = (model["summary"][block - 1::block] >> (1 + stage)) & 1
        if np.any(summary_bit != fast["applied"][stage][:len(summary_bit)]):
            problems.append("stage %d applied state differs" % stage)
        if fast["refused"][stage] != notch.refused:
            problems.append("stage %d refused updates differ" % stage)
    return problems


# C/N0 from the 1-ms sums

def noise_offsets(length):
    """Code offsets of the noise correlators in chips, far from the prompt and from each other."""
    return length // 10 + (length // 20) * np.arange(16)


def correlator_sums(scenario, code_i, code_q, blanked, first_period):
    """Coherent 1-ms sums of the output levels against the truth replica (row 0) and the
    noise correlators, the same replica at the code offsets of noise_offsets."""
    satellite = scenario.satellite()
    chips_of_code = chip_values_of(satellite)
    offsets = np.concatenate([[0], noise_offsets(satellite.length)])
    periods = scenario.counts // PERIOD
    sums = np.zeros((len(offsets), periods - first_period), dtype=np.complex128)
    for number in range(first_period, periods):
        counts = np.arange(number * PERIOD, (number + 1) * PERIOD, dtype=np.int64)
        part = slice(counts[0], counts[-1] + 1)
        levels = (2 * code_i[part].astype(np.float64) + 1) + 1j * (2 * code_q[part].astype(np.float64) + 1)
        if blanked is not None:
            levels[blanked[part]] = 0
        wiped = levels * np.exp(-2j * np.pi * (satellite.carrier_phase + satellite.carrier_cycles(counts)))
        whole = np.floor(satellite.chips(counts)).astype(np.int64)
        index = (whole[None, :] - offsets[:, None]) % satellite.length
        sums[:, number - first_period] = (chips_of_code[index] * wiped[None, :]).sum(axis=1)
    return sums


def chip_values_of(satellite):
    return 1.0 - 2.0 * np.asarray(satellite.code, dtype=np.float64)


def cn0_db(sums):
    """C/N0 from the coherent power of the prompt over the noise correlators' variance.

    Every noise correlator has its mean taken out, which removes the constant
    leak of the code's own sidelobes.
    """
    prompt = sums[0]
    periods = len(prompt)
    noise = sums[1:] - sums[1:].mean(axis=1, keepdims=True)
    variance = np.sum(np.abs(noise) ** 2) / (noise.shape[0] * (periods - 1))
    signal = abs(np.mean(prompt)) ** 2 - variance / periods
    if signal <= 0:
        return None
    return 10 * math.log10(signal / variance / (PERIOD / SAMPLE_RATE))


# Figures

SETTLE_MS = 10
CW_ONSET = 5.0123e-3
HOP_TIME = 20.0321e-3
SEEDS = {"L1": 11, "L5": 12}
TONES = {"L1": dict(near=0.4e6, far=-1.5e6, hop=-0.9e6), "L5": dict(near=3.0e6, far=-2.0e6, hop=1.2e6)}

# blanker settings (PRE, POST, THRESHOLD, MAX_RUN, RELEASE) for the two gain rules
BLANK_SETTINGS = {True: (15, 40, 50, 4096, 256), False: (15, 40, 338, 4096, 256)}
NOTCH_K = 6
NOTCH_M = 22
RETUNE_M = 26
RESET = NotchConfig()

# RMS of the I part in levels for the loaded tone rows, a gain loop that puts the tone's peak near full scale
LOADED_RMS = 10.0


def blank_config(settings):
    config = BandConfig.reset()
    config.blank_en = True
    config.pre, config.post, config.threshold, config.max_run, config.release = settings
    return config


def notch_config(stages, k=NOTCH_K, m=NOTCH_M, detect_on=RESET.detect_on, detect_off=RESET.detect_off):
    config = BandConfig.reset()
    for stage in range(stages):
        config.notch[stage] = NotchConfig(mode=ADAPT, k=k, m=m, detect_on=detect_on, detect_off=detect_off)
    config.req_auto = True
    return config


def fixed_config(frequency, k=NOTCH_K):
    """Stage 0 fixed on the tone, the quantizer's floor for a notch of that width."""
    config = BandConfig.reset()
    zero = np.exp(2j * np.pi * frequency / SAMPLE_RATE) * ((1 << 14) - 1)
    config.notch[0] = NotchConfig(mode=FIXED, k=k, zp_re=int(round(zero.real)), zp_im=int(round(zero.imag)))
    config.req_auto = True
    return config


def tone_frequency(z):
    return np.angle(z) / (2 * np.pi) * SAMPLE_RATE


def half_width(k):
    """Half the notch width in Hz (the whole notch is about 2^-K * 13 MHz wide)."""
    return 2.0 ** -k * 13e6 / 2


def first_applied(applied, block, after):
    """Milliseconds from count after to the first block start that has the stage applied."""
    starts = np.arange(len(applied)) * block
    found = np.flatnonzero(applied & (starts >= after))
    return None if len(found) == 0 else (starts[found[0]] - after) / SAMPLE_RATE * 1e3


def settled(applied, z, block, after, frequency, k=NOTCH_K):
    """First block from which the stage stays applied with its zero within half the notch width
    of frequency to the end of the run, and the milliseconds from count after to it."""
    starts = np.arange(len(applied)) * block
    good = applied & (np.abs(tone_frequency(z) - frequency) < half_width(k))
    bad = np.flatnonzero(~good)
    first = 0 if len(bad) == 0 else bad[-1] + 1
    first = max(first, int(np.searchsorted(starts, after)))
    if first >= len(applied):
        return None, None
    return first, (starts[first] - after) / SAMPLE_RATE * 1e3


def run_case(case):
    """One scenario through one chain: C/N0 and the stage records."""
    name, scenario, config, kind, retune = case
    began = time.time()
    codes_i, codes_q = scenario.samples()
    result = dict(name=name, band=scenario.band, kind=kind)
    if kind == "off":
        sums = correlator_sums(scenario, codes_i, codes_q, None, SETTLE_MS)
    else:
        out = fast_chain(scenario.band, codes_i, codes_q, config, kind == "float", retune)
        sums = correlator_sums(scenario, out["code_i"], out["code_q"], out["blanked"], SETTLE_MS)
        for item in ("pulses", "overloads", "applied", "z", "gains", "refused"):
            result[item] = out[item]
        result["blanked"] = float(np.mean(out["blanked"]))
    result["cn0"] = cn0_db(sums)
    result["seconds"] = time.time() - began
    return result


def equality_case(case):
    """fast_chain against the model's own chain on one input."""
    name, scenario, config, floating, retune = case
    began = time.time()
    codes_i, codes_q = scenario.samples()
    problems = compare_with_model(scenario.band, codes_i, codes_q, config, floating, retune)
    return dict(name=name, counts=len(codes_i), problems=problems, seconds=time.time() - began)


def equality_cases(ms):
    """Inputs that reach every rule the figures use: windows with reach-back, forced closes and
    holds, adapting, refused and fixed zeros, gain steps, and a new M put in force."""
    stress = blank_config((15, 40, 50, 300, 40))
    stress.notch[0] = NotchConfig(mode=ADAPT, k=6, m=18)
    stress.notch[1] = NotchConfig(mode=ADAPT, k=4, m=20)
    stress.req_auto = True
    fixed = fixed_config(TONES["L5"]["near"], k=7)
    fixed.notch[1] = NotchConfig(mode=ADAPT, k=8, m=20)
    fixed.req_auto = False
    fixed.gain = 700
    pulsed = BandScenario("L1", ms / 1000, 21, pulses=Pulses(rate=20000),
                          tones=[Tone(30.0, TONES["L1"]["near"], 0.4e-3)])
    tones = BandScenario("L5", ms / 1000, 22, tones=[Tone(20.0, TONES["L5"]["near"]),
                                                     Tone(15.0, TONES["L5"]["far"], 1e-3)])
    retuned = BandScenario("L1", ms / 1000, 23, tones=[Tone(20.0, TONES["L1"]["near"], 0.3e-3),
                                                       Tone(17.0, TONES["L1"]["far"], 0.9e-3)])
    chosen = []
    for kind in ("int", "float"):
        chosen += [("pulses and tone, %s" % kind, pulsed, stress, kind == "float", None),
                   ("fixed and adapting stages, %s" % kind, tones, fixed, kind == "float", None),
                   ("M raised after detection, %s" % kind, retuned, notch_config(2, 6, 20), kind == "float",
                    (4, 26))]
    return chosen


def retune_for(band):
    """Software raises M to RETUNE_M with an APPLY about 1 ms after it sees a stage applied."""
    return round(1e-3 * SAMPLE_RATE / BLOCK[band]), RETUNE_M


def figure_cases(seconds, quiet_seconds, hop_seconds):
    chosen = []
    for band in ("L1", "L5"):
        seed = SEEDS[band]
        tone = TONES[band]
        retune = retune_for(band)
        dme = BandScenario(band, seconds, seed, pulses=Pulses())
        dme_out = BandScenario(band, seconds, seed, pulses=Pulses(), pulses_in_gain=False)
        cw20 = BandScenario(band, seconds, seed, tones=[Tone(20.0, tone["near"], CW_ONSET)])
        loaded = BandScenario(band, seconds, seed, tones=[Tone(20.0, tone["near"], CW_ONSET)],
                              rms_levels=LOADED_RMS)
        cw30 = BandScenario(band, seconds, seed, tones=[Tone(30.0, tone["near"], CW_ONSET)])
        two = BandScenario(band, seconds, seed, tones=[Tone(20.0, tone["near"], CW_ONSET),
                                                       Tone(20.0, tone["far"], CW_ONSET)])
        hop = BandScenario(band, hop_seconds, seed, tones=[Tone(20.0, tone["near"], CW_ONSET, HOP_TIME,
                                                                tone["hop"])])
        quiet = BandScenario(band, quiet_seconds, seed + 100)
        chosen += [("reference", dme.clean(), None, "off", None), ("dme", dme, None, "off", None),
                   ("dme out", dme_out, None, "off", None), ("cw20", cw20, None, "off", None),
                   ("cw30", cw30, None, "off", None), ("two", two, None, "off", None),
                   ("cw20 fixed", cw20, fixed_config(tone["near"]), "int", None),
                   ("loaded fixed", loaded, fixed_config(tone["near"]), "int", None)]
        for kind in ("int", "float"):
            chosen += [("dme", dme, blank_config(BLANK_SETTINGS[True]), kind, None),
                       ("dme out", dme_out, blank_config(BLANK_SETTINGS[False]), kind, None),
                       ("cw20", cw20, notch_config(1), kind, None),
                       ("cw20 reset", cw20, notch_config(1, RESET.k, RESET.m), kind, None),
                       ("cw20 retune", cw20, notch_config(1), kind, retune),
                       ("loaded retune", loaded, notch_config(1), kind, retune),
                       ("cw30", cw30, notch_config(1), kind, None),
                       ("cw30 retune", cw30, notch_config(1), kind, retune),
                       ("two", two, notch_config(2), kind, None),
                       ("two retune", two, notch_config(2), kind, retune),
                       ("hop", hop, notch_config(1), kind, None),
                       ("hop retune", hop, notch_config(1), kind, retune),
                       ("quiet reset", quiet, notch_config(2, RESET.k, RESET.m), kind, None),
                       ("quiet", quiet, notch_config(2), kind, None)]
    return [((case[1].band, case[0], case[3]), case) for case in chosen]


class Table:
    def __init__(self):
        self.rows = []

    def add(self, band, figure, chain, value, target="", met=None):
        verdict = "" if met is None else ("met" if met else "MISSED")
        self.rows.append((band, figure, chain, value, target, verdict))

    def text(self):
        heading = ("Band", "Figure", "Chain", "Value", "Target", "")
        widths = [max(len(str(row[column])) for row in self.rows + [heading]) for column in range(6)]
        lines = ["  ".join(str(item).ljust(width) for item, width in zip(row, widths)).rstrip()
                 for row in [heading] + self.rows]
        lines.insert(1, "  ".join("-" * width for width in widths))
        return "\n".join(lines)


def db_text(value):
    return "signal not found" if value == math.inf else "%.2f dB" % value


def ms_text(value):
    return "never" if value is None else "%.2f ms" % value


def figures(results, table):
    """The figures of both bands from the case results."""
    for band in ("L1", "L5"):
        tone = TONES[band]
        block = BLOCK[band]
        settle = SETTLE_MS * PERIOD // block
        onset = int(round(CW_ONSET * SAMPLE_RATE))
        hop_count = int(round(HOP_TIME * SAMPLE_RATE))

        def get(name, kind):
            return results[(band, name, kind)]

        reference = get("reference", "off")["cn0"]

        def loss(name, kind):
            found = get(name, kind)["cn0"]
            return math.inf if found is None else reference - found

        table.add(band, "C/N0 without interference, chain off", "-", "%.2f dB-Hz" % reference)
        for name, label in (("dme", "DME, no blanking"), ("dme out", "DME, pulses out of the gain, no blanking"),
                            ("cw20", "CW 20 dB, notch off"), ("cw30", "CW 30 dB, notch off"),
                            ("two", "two tones, notches off")):
            table.add(band, label + ", loss", "-", db_text(loss(name, "off")))
        table.add(band, "CW 20 dB, stage 0 fixed on the tone (floor), loss", "int",
                  db_text(loss("cw20 fixed", "int")))
        table.add(band, "CW 20 dB at %g levels RMS, stage 0 fixed on the tone, loss" % LOADED_RMS, "int",
                  db_text(loss("loaded fixed", "int")))
        for kind in ("int", "float"):
            for name, label in (("dme", "DME, blanking, loss"),
                                ("dme out", "DME, pulses out of the gain, blanking, loss")):
                result = get(name, kind)
                table.add(band, label, kind, "%s (%.2f%% blanked, %d overloads)" % (
                    db_text(loss(name, kind)), 100 * result["blanked"], result["overloads"]), "<= 1.0 dB",
                    loss(name, kind) <= 1.0)
            for name, label, limited in (("cw20", "CW 20 dB", True), ("cw20 reset", "CW 20 dB, reset K and M", True),
                                         ("cw20 retune", "CW 20 dB, retuned", True),
                                         ("loaded retune", "CW 20 dB at %g levels RMS, retuned" % LOADED_RMS, True),
                                         ("cw30", "CW 30 dB", False), ("cw30 retune", "CW 30 dB, retuned", False)):
                result = get(name, kind)
                delay = first_applied(result["applied"][0], block, onset)
                error = np.mean(tone_frequency(result["z"][0][settle:])) - tone["near"]
                table.add(band, label + ", applied after onset", kind, ms_text(delay), "<= 2 ms",
                          delay is not None and delay <= 2.0)
                table.add(band, label + ", loss", kind, db_text(loss(name, kind)), "<= 3.0 dB" if limited else "",
                          loss(name, kind) <= 3.0 if limited else None)
                table.add(band, label + ", frequency error of arg z", kind, "%+.0f Hz" % error)
            for name, label in (("two", "two tones"), ("two retune", "two tones, retuned")):
                result = get(name, kind)
                found = []
                for stage in range(2):
                    late = tone_frequency(result["z"][stage][-1])
                    nearest = min((tone["near"], tone["far"]), key=lambda value: abs(value - late))
                    first, delay = settled(result["applied"][stage], result["z"][stage], block, onset, nearest)
                    error = None if first is None else np.mean(tone_frequency(result["z"][stage][first:])) - nearest
                    found.append((nearest, delay, error))
                own = found[0][0] != found[1][0] and found[0][1] is not None and found[1][1] is not None
                table.add(band, label + ", both applied, each on its own tone", kind, "; ".join(
                    "stage %d on %.1f MHz %s after onset (%s)" % (
                        stage, item[0] / 1e6, ms_text(item[1]), "never" if item[2] is None else "%+.0f Hz" % item[2])
                    for stage, item in enumerate(found)), "both applied", own)
                table.add(band, label + ", loss", kind, db_text(loss(name, kind)))
            for name, label in (("hop", "hop"), ("hop retune", "hop, retuned")):
                result = get(name, kind)
                _, again = settled(result["applied"][0], result["z"][0], block, hop_count, tone["hop"])
                hop_block = -(-hop_count // block)
                dropped = not np.all(result["applied"][0][hop_block:])
                table.add(band, label + ", applied on the new tone after the hop", kind,
                          ms_text(again) + (" (removed on the way)" if dropped else " (stayed applied)"), "<= 2 ms",
                          again is not None and again <= 2.0)
            for name, label in (("quiet reset", "noise only, reset K, M and thresholds"),
                                ("quiet", "noise only, K = %d, M = %d" % (NOTCH_K, NOTCH_M))):
                result = get(name, kind)
                applied = any(bool(np.any(stage)) for stage in result["applied"])
                largest = max(float(np.max(np.abs(stage) ** 2)) for stage in result["z"])
                table.add(band, label + ", %d ms" % round(len(result["applied"][0]) * block / PERIOD), kind,
                          "%s, largest |z|^2 %.4f" % ("applied" if applied else "never applied", largest),
                          "never applied", not applied)
        for name, label in (("dme", "DME"), ("dme out", "DME, pulses out of the gain"), ("cw20", "CW 20 dB"),
                            ("cw20 retune", "CW 20 dB, retuned"), ("loaded retune", "CW 20 dB loaded, retuned"),
                            ("cw30", "CW 30 dB"), ("cw30 retune", "CW 30 dB, retuned"), ("two", "two tones"),
                            ("two retune", "two tones, retuned")):
            difference = loss(name, "int") - loss(name, "float")
            table.add(band, label + ", implementation loss (int against float)", "int",
                      "%+.2f dB" % difference if math.isfinite(difference) else "signal not found",
                      "<= 0.5 dB", difference <= 0.5)


def settings_text():
    lines = ["Settings:"]
    for rule, label in ((True, "gain from the whole input"), (False, "gain without the pulses")):
        pre, post, threshold, max_run, release = BLANK_SETTINGS[rule]
        lines.append("  blanker, %s: PRE %d, POST %d, THRESHOLD %d, MAX_RUN %d, RELEASE %d" % (
            label, pre, post, threshold, max_run, release))
    lines.append("  notch stages: ADAPT, K %d, M %d, DETECT_ON 0x%04X, DETECT_OFF 0x%04X, zp 0; requantizer AUTO, "
                 "TARGET 0x%02X, MIN %d, GAIN 256 at the start" % (NOTCH_K, NOTCH_M, RESET.detect_on,
                                                                    RESET.detect_off, BandConfig().target,
                                                                    BandConfig().min_count))
    lines.append("  reset rows: K %d, M %d; retuned rows: M %d put in force by an APPLY %d blocks (L1) or %d "
                 "blocks (L5) after the stage is first applied" % (RESET.k, RESET.m, RETUNE_M, retune_for("L1")[0],
                                                                     retune_for("L5")[0]))
    lines.append("  gain: RMS of the I part at 5 levels for the mean power of the whole input (%g levels in the "
                 "loaded rows); pulses out of the gain: the same without the pulses' power" % LOADED_RMS)
    lines.append("  satellite 45 dB-Hz, 1370 Hz Doppler; C/N0 from %d ms on; CW onset at %.4f ms, hop at "
                 "%.4f ms" % (SETTLE_MS, CW_ONSET * 1e3, HOP_TIME * 1e3))
    for band in ("L1", "L5"):
        tone = TONES[band]
        lines.append("  %s tones: %.1f MHz, second tone %.1f MHz, hop to %.1f MHz" % (
            band, tone["near"] / 1e6, tone["far"] / 1e6, tone["hop"] / 1e6))
    return "\n".join(lines)


def check():
    """A short run of each kind of figure, with its limit, and the fast chain against the model."""
    failures = []
    cases = [("cw", BandScenario("L1", 0.02, 31, tones=[Tone(20.0, TONES["L1"]["near"], CW_ONSET)]),
              notch_config(1), "int", None),
             ("quiet", BandScenario("L5", 0.02, 32), notch_config(2, RESET.k, RESET.m), "int", None),
             ("reference", BandScenario("L5", 0.03, 33), None, "off", None),
             ("dme", BandScenario("L5", 0.03, 33, pulses=Pulses(), pulses_in_gain=False),
              blank_config(BLANK_SETTINGS[False]), "int", None)]
    with Pool(8) as pool:
        waiting = pool.map_async(equality_case, equality_cases(3), chunksize=1)
        done = pool.map(run_case, cases, chunksize=1)
        equal = waiting.get()
    for result in equal:
        print("fast chain against mitigation.Chain, %s, %d counts: %s" % (
            result["name"], result["counts"], "; ".join(result["problems"]) or "equal"))
        failures += result["problems"]
    cw, quiet, reference, dme = done
    block = BLOCK["L1"]
    delay = first_applied(cw["applied"][0], block, int(round(CW_ONSET * SAMPLE_RATE)))
    error = np.mean(tone_frequency(cw["z"][0][SETTLE_MS * PERIOD // block:])) - TONES["L1"]["near"]
    print("L1 CW 20 dB: applied %s after onset, arg z %+.0f Hz off the tone" % (ms_text(delay), error))
    if delay is None or delay > 2.0:
        failures.append("CW not applied within 2 ms")
    if abs(error) >= half_width(NOTCH_K) or not np.all(cw["applied"][0][SETTLE_MS * PERIOD // block:]):
        failures.append("notch not held on the tone")
    applied = any(bool(np.any(stage)) for stage in quiet["applied"])
    print("L5 noise only at reset values: %s" % ("applied" if applied else "never applied"))
    if applied:
        failures.append("false detection")
    loss = reference["cn0"] - dme["cn0"]
    print("L5 DME, pulses out of the gain: loss %.2f dB with blanking" % loss)
    if loss > 1.0:
        failures.append("DME loss above 1.0 dB")
    for failure in failures:
        print("FAIL: " + failure)
    print("MITLOSS CHECK: %s" % ("FAIL" if failures else "PASS"))
    return 1 if failures else 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cpg_model.mitloss", description=__doc__)
    commands = parser.add_subparsers(dest="command", required=True)
    run = commands.add_parser("figures", help="measure every figure and write the table")
    run.add_argument("--jobs", type=int, default=8)
    run.add_argument("--out", required=True)
    run.add_argument("--ms", type=int, default=300, help="length of the loss scenarios")
    run.add_argument("--quiet-ms", type=int, default=200, help="length of the noise-only scenarios")
    run.add_argument("--equal-ms", type=int, default=10, help="length of the inputs of the equality check")
    commands.add_parser("check", help="the short self-checking run")
    options = parser.parse_args(argv)
    if options.command == "check":
        return check()
    os.makedirs(options.out, exist_ok=True)
    began = time.time()
    named = figure_cases(options.ms / 1000, options.quiet_ms / 1000, 40e-3)
    equal = equality_cases(options.equal_ms)
    with Pool(max(1, options.jobs)) as pool:
        waiting = pool.map_async(equality_case, equal, chunksize=1)
        done = pool.map(run_case, [case for _, case in named], chunksize=1)
        equal_results = waiting.get()
    results = {key: result for (key, _), result in zip(named, done)}
    table = Table()
    figures(results, table)
    lines = [table.text(), "", settings_text(), ""]
    failures = 0
    for result in equal_results:
        state = "equal" if not result["problems"] else "DIFFERENT: " + "; ".join(result["problems"])
        failures += bool(result["problems"])
        lines.append("fast chain against mitigation.Chain, %s, %d counts: %s" % (
            result["name"], result["counts"], state))
    lines.append("%d cases in %.0f s" % (len(named), time.time() - began))
    text = "\n".join(lines)
    print(text)
    with open(os.path.join(options.out, "figures.txt"), "w") as handle:
        handle.write(text + "\n")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
