"""Search cases for the acquisition testbench: stream, slot settings and expected results."""
import os

import numpy as np

from . import codes
from .acq import FloatDetector, Search, SearchConfig, record_words
from .defs import DEFS
from .nco import BAND_L1, BAND_L5, BLOCK, ONE_CHIP, Segment, wrap
from .scenario import SatelliteSpec, Scenario, ScenarioSpec
from .signal import truth_state

CASE_PARAMS = (
    "band", "start_block", "coh_log2", "noncoh", "bin_spacing", "rate_step", "freq_o", "rate_o",
    "period", "chip", "frac", "sec_index", "sym_len", "sym_phase", "fe_shift", "mf_shift",
    "segments", "samples", "code_length", "sec_length", "boc", "k_aid", "g_nom", "assist_symbols",
)


def make_case(name, band, code_seed, prn, doppler, rate, cn0, code_offset, freq_offset, rate_step_hz,
              coh_log2, noncoh, fe_shift, mf_shift, secondary_length=0, boc=False, assist=False, seed=1):
    """A search whose prediction misses the truth by code_offset chips and freq_offset Hz."""
    track_rate = 20.46e6 if band == BAND_L1 else 40.92e6
    channel = 24 if band == BAND_L1 else 36
    spec = ScenarioSpec(name=name, build="l1" if band == BAND_L1 else "l1l5", seed=seed, counts=0,
                        satellites=[SatelliteSpec(channel=channel, band=band, prn=prn,
                                                  code_length=1023 if prn else 10230, boc=boc,
                                                  secondary_length=secondary_length, doppler=doppler,
                                                  rate=rate, code_phase=321.7, cn0=cn0, data=assist,
                                                  code_seed=code_seed)])
    start_block = 40
    config = SearchConfig(start_block=start_block, coh_log2=coh_log2, noncoh=noncoh,
                          bin_spacing=int(round(1000.0 / (2 ** coh_log2) / 2 / track_rate * 2 ** 48)),
                          rate_step=int(round(rate_step_hz / track_rate ** 2 * 2 ** 72)),
                          fe_shift=fe_shift, mf_shift=mf_shift)
    milliseconds = (1 << coh_log2) * (noncoh + 1)
    scale = 2 if band == BAND_L1 else 1
    spec.counts = scale * BLOCK * start_block + 40920 * (milliseconds + 2)
    scenario = Scenario(spec)
    target = scenario.target(0)
    satellite = scenario.satellites[0]
    state = truth_state(satellite, BLOCK * start_block, target.k_aid, target.g_nom)
    offset = int(round(freq_offset / track_rate * 2 ** 64))
    config.segments = [Segment(start=scale * BLOCK * start_block, freq=state.freq_p - offset,
                               rate=state.rate_p, jerk=state.jerk, code=state.code_seg)]
    position = (state.chip * ONE_CHIP + state.frac + int(code_offset * ONE_CHIP)) % (target.length * ONE_CHIP)
    config.period, config.chip, config.frac = state.period, position >> 40, position & (ONE_CHIP - 1)
    config.sec_index = state.sec_index
    if assist:
        config.sym_len = 20 if band == BAND_L1 else 10
        config.sym_phase = state.period % config.sym_len
        first_bit = state.period // config.sym_len
        config.assist = satellite.data[first_bit:first_bit + 200]
    return scenario, target, config


CASES = {
    "l1_ca": dict(band=BAND_L1, code_seed=1, prn=9, doppler=1234.0, rate=0.8, cn0=40.0, code_offset=37.25,
                  freq_offset=150.0, rate_step_hz=0.5, coh_log2=3, noncoh=1, fe_shift=8, mf_shift=0),
    "l1_boc_assist": dict(band=BAND_L1, code_seed=2, prn=0, doppler=-2345.0, rate=-1.1, cn0=42.0,
                          code_offset=81.5, freq_offset=-90.0, rate_step_hz=0.6, coh_log2=4, noncoh=0,
                          fe_shift=8, mf_shift=1, boc=True, assist=True),
    "l5_secondary": dict(band=BAND_L5, code_seed=3, prn=0, doppler=845.0, rate=0.3, cn0=45.0, code_offset=60.0,
                         freq_offset=40.0, rate_step_hz=0.4, coh_log2=3, noncoh=0, fe_shift=7, mf_shift=3,
                         secondary_length=10),
}


def write_case(name, folder):
    scenario, target, config = make_case(name, **CASES[name])
    search = Search(target, config)
    count = search.samples_needed()
    blocks = -(-count // BLOCK)
    parts = [scenario.tracking_block(target.band, config.start_block + block) for block in range(blocks)]
    samples_i = np.concatenate([part[0] for part in parts])
    samples_q = np.concatenate([part[1] for part in parts])
    result = search.run(samples_i, samples_q, keep_partial_sums=True)
    statistic_float = FloatDetector(Search(target, config)).run(samples_i, samples_q)
    words = record_words(search, result, slot=0, map_written=True)
    os.makedirs(folder, exist_ok=True)

    def hexfile(file_name, values, width):
        digits = (width + 3) // 4
        with open(os.path.join(folder, file_name), "w") as handle:
            for value in values or [0]:
                handle.write(format(wrap(int(value), width), "0{}x".format(digits)) + "\n")

    params = dict(band=target.band, start_block=config.start_block, coh_log2=config.coh_log2,
                  noncoh=config.noncoh, bin_spacing=config.bin_spacing, rate_step=config.rate_step,
                  freq_o=config.freq_o, rate_o=config.rate_o, period=config.period, chip=config.chip,
                  frac=config.frac, sec_index=config.sec_index, sym_len=config.sym_len,
                  sym_phase=config.sym_phase, fe_shift=config.fe_shift, mf_shift=config.mf_shift,
                  segments=len(config.segments), samples=count, code_length=target.length,
                  sec_length=target.sec_length, boc=int(target.boc), k_aid=target.k_aid, g_nom=target.g_nom,
                  assist_symbols=0 if config.assist is None else len(config.assist))
    hexfile("params.hex", [params[key] for key in CASE_PARAMS], 64)
    hexfile("code.hex", codes.pack_words(target.code, DEFS["CODE_WORDS_PRIMARY"]), 64)
    secondary = target.secondary if target.secondary is not None else []
    hexfile("secondary.hex", codes.pack_words(secondary, DEFS["CODE_WORDS_SECONDARY"]), 64)
    hexfile("segments.hex", [segment.pack() for segment in config.segments], DEFS["SEG_W"])
    assist_words = []
    if config.assist is not None:
        for first in range(0, len(config.assist), 128):
            assist_words.append(sum(int(bit) << index for index, bit in enumerate(config.assist[first:first + 128])))
    hexfile("assist.hex", assist_words, 128)
    hexfile("samples.hex", [(wrap(int(i), 6) << 6) | wrap(int(q), 6)
                            for i, q in zip(samples_i[:count], samples_q[:count])], 12)
    partial = []
    for ps_i, ps_q in result.partial_sums:
        partial += [(wrap(int(a), 16) | (wrap(int(b), 16) << 16)) for a, b in zip(ps_i, ps_q)]
    hexfile("partial.hex", partial, 32)
    cells = result.cells.reshape(-1)
    hexfile("map.hex", [sum(int(cells[4 * beat + i]) << (32 * i) for i in range(4)) for beat in range(len(cells) // 4)], 128)
    hexfile("record.hex", words, 32)
    statistic = result.statistic()
    with open(os.path.join(folder, "case.txt"), "w") as handle:
        handle.write(f"name {name}\n")
        for key in CASE_PARAMS:
            handle.write(f"{key} {params[key]}\n")
        handle.write(f"floor {result.floor}\n")
        for power, hypothesis, bin_index, rate in result.peaks:
            handle.write(f"peak power {power} hypothesis {hypothesis} bin {bin_index} rate {rate}\n")
        handle.write(f"saturations {result.mf_saturations} {result.cell_saturations}\n")
        handle.write(f"statistic {10 * np.log10(statistic):.3f} dB, floating point "
                     f"{10 * np.log10(statistic_float):.3f} dB\n")
    difference = 10 * np.log10(statistic / statistic_float)
    print(f"{name}: peak h {result.peaks[0][1]} bin {result.peaks[0][2]} rate {result.peaks[0][3]}, "
          f"statistic {10 * np.log10(statistic):.2f} dB, {difference:+.2f} dB from floating point")
    return abs(difference) <= 1.0


def write_cases(folder, names=None):
    failures = 0
    for name in names or CASES:
        failures += not write_case(name, os.path.join(folder, name))
    return failures
