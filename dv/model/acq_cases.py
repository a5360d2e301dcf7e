#!/usr/bin/env python3
"""Write the acquisition test cases and their expected results.

Each case is described in physical units here and written as an integer case
file for the testbench. The expected file holds the floating-point detector's
statistic and peak, and the bit-exact model's record fields.
"""

import argparse
import math
import os

import numpy as np

import acq_detector
import acq_fixed
import acq_scenario

FS_BAND = 40.92e6


def band_per_track_of(band):
    return 2 if band == 0 else 1
CHIP_RATE = {0: 1.023e6, 1: 10.23e6}
KAID = {0: 1.0 / 1540, 1: 1.0 / 115}
CODE_NOM = {0: 54975581389, 1: 274877906944}


def build(name, band=0, slot=0, build_l5=0, seed=1, start_block=40, coh_log2=3, noncoh=1,
          bin_hz=None, rate_step_hz=0.0, fe_shift=None, mf_shift=0, assist=0, map_en=0,
          code_kind=0, prn=7, code_len=None, boc=0, sec_len=0, doppler=1500.0,
          pred_rate=0.0, res_freq=0.0, res_rate=0.0, hyp=100.5, cn0=48.0, data=0,
          sym_shift=0, assist_flip=-1, freq_o_hz=0.0, rate_o_hz=0.0, margin=3000,
          feed_gap=1, kaid_word=None, switch_ms=0, switch_doppler=0.0, switch_rate=0.0, jerk=0,
          code_frac_chips=0.25, code_chip=None, base_periods=4000):
    fs_track = FS_BAND / 2 if band == 0 else FS_BAND
    decim = 10 if band == 0 else 2
    code_len = code_len or (1023 if band == 0 else 10230)
    n_coh = 1 << coh_log2
    total_ms = (noncoh + 1) * n_coh
    if bin_hz is None:
        bin_hz = 500.0 / n_coh
    if fe_shift is None:
        fe_shift = 9 if band == 0 else 7
    if kaid_word is None:
        kaid_word = int(round(KAID[band] * 2 ** 38))

    # prediction and search registers, in NCO units of tracking samples
    seg_f = int(round(doppler / fs_track * 2 ** 64))
    seg_r = int(round(pred_rate / fs_track ** 2 * 2 ** 72))
    freq_o = int(round(freq_o_hz / fs_track * 2 ** 64))
    rate_o = int(round(rate_o_hz / fs_track ** 2 * 2 ** 72))
    bin_word = int(round(bin_hz / fs_track * 2 ** 48))
    rate_step = int(round(rate_step_hz / fs_track ** 2 * 2 ** 72))

    # run timeline: tracking index of the first sample fed and of S
    m_s = 1024 * start_block
    # a second segment switching at an even receiver count inside the search
    seg2_start = 0
    if switch_ms:
        switch_index = m_s + switch_ms * int(fs_track / 1000) + 333
        seg2_start = switch_index * band_per_track_of(band)
    first_index = m_s - margin
    n_samples = total_ms * int(fs_track / 1000) + margin + 64
    band_per_track = 2 if band == 0 else 1
    n_s = margin * band_per_track

    # replica at S and the signal delayed by hyp decimated samples
    if code_chip is None:
        code_chip = 300 if band == 0 else 3000
    code_frac = int(round(code_frac_chips * 2 ** 40))
    chip_rate_track = CHIP_RATE[band] / fs_track
    rep_chips = code_chip + code_frac / 2 ** 40
    sig_chips_s = rep_chips - hyp * decim * chip_rate_track
    f_true = doppler + freq_o_hz + res_freq
    rate_true = pred_rate + rate_o_hz + res_rate
    code_rate_band = (CHIP_RATE[band] + f_true * KAID[band]) / FS_BAND
    code_accel_band = rate_true * KAID[band] / FS_BAND ** 2
    sig_chips_0 = base_periods * code_len + sig_chips_s - n_s * code_rate_band
    freq_band = f_true / FS_BAND - rate_true * n_s / FS_BAND ** 2
    accel_band = rate_true / FS_BAND ** 2

    # data bits change every 20 signal periods (L1) or 10 (L5); symbols follow them
    data_period = 20 if band == 0 else 10
    p_sig_s = int(math.floor((base_periods * code_len + sig_chips_s) / code_len))
    sym_phase = p_sig_s % data_period
    sym_base = p_sig_s // data_period + sym_shift

    noise_sigma = 2560.0
    noise_scale = int(round(noise_sigma * 65536 / 37837.0))
    snr = 10 ** (cn0 / 10) / FS_BAND
    amp = max(1, int(round(noise_sigma * math.sqrt(2 * snr))))

    case = dict(
        band=band, slot=slot, build=build_l5, seed=seed, start_block=start_block,
        coh_log2=coh_log2, noncoh=noncoh, bin=bin_word, rate_step=rate_step,
        freq_o=freq_o, rate_o=rate_o, fe_shift=fe_shift, mf_shift=mf_shift,
        assist_en=assist, sym_len=data_period, sym_phase=sym_phase, map_en=map_en,
        code_len=code_len, code_kind=code_kind, prn=prn, boc=boc, sec_len=sec_len,
        kaid=kaid_word, code_nom=CODE_NOM[band],
        code_frac=code_frac, code_chip=code_chip, code_period=0, code_sec=0,
        seg_f=seg_f, seg_r=seg_r, seg_j=jerk, seg_g=0, seg2_start=seg2_start,
        seg2_f=int(round(switch_doppler / fs_track * 2 ** 64)),
        seg2_r=int(round(switch_rate / fs_track ** 2 * 2 ** 72)), seg2_j=jerk, seg2_g=-300,
        first_index=first_index, n_samples=n_samples, feed_gap=feed_gap,
        sig_amp=amp, noise_scale=noise_scale, q_log2=10,
        sig_phase0=0, sig_freq=int(round(freq_band * 2 ** 64)),
        sig_accel=int(round(accel_band * 2 ** 64)),
        sig_code0=int(round(sig_chips_0 * 2 ** 32)),
        sig_code_rate=int(round(code_rate_band * 2 ** 32)),
        sig_code_accel=int(round(code_accel_band * 2 ** 64)),
        data_on=data, data_period=data_period, sym_base=sym_base, assist_flip=assist_flip)
    return name, case


# Sweep families: signal and code, and search length. Window centres sit on
# quarter chips, so a delay on a hypothesis keeps a BOC half chip in one window.
FAMILIES = {
    "l1_ca": dict(band=0, code_kind=0, code_frac_chips=0.025),
    "l1_boc": dict(band=0, code_kind=1, code_len=4092, boc=1, code_frac_chips=0.025),
    "l5": dict(band=1, build_l5=1, code_kind=1, code_frac_chips=0.125, feed_gap=5),
}
LENGTHS = {
    "n8m64": dict(coh_log2=3, noncoh=63, rate_step_hz=100.0, cn0=38.0),
    "n8m4": dict(coh_log2=3, noncoh=3, rate_step_hz=100.0, cn0=44.0),
    "n8m2": dict(coh_log2=3, noncoh=1, rate_step_hz=100.0, cn0=44.0),
    "n128": dict(coh_log2=7, noncoh=0, rate_step_hz=30.0, cn0=32.0),
}


def sweep_case(name, family, length, rate_mid, bin_mid, delay_mid, seed):
    """A residual inside the grid: rate one step below the prediction or one
    and a half, Doppler two bins up or two and a half, delay on hypothesis 100
    or midway to 101."""
    settings = dict(FAMILIES[family])
    settings.update(LENGTHS[length])
    n_coh = 1 << settings["coh_log2"]
    bin_hz = 500.0 / n_coh
    step = settings["rate_step_hz"]
    band = settings["band"]
    long_block = settings["coh_log2"] == 7
    settings["mf_shift"] = (3 if band else 2) if long_block else (2 if band else 0)
    return build(name, seed=seed, res_rate=-(1.5 if rate_mid else 1.0) * step,
                 res_freq=(2.5 if bin_mid else 2.0) * bin_hz, hyp=100.5 if delay_mid else 100.0,
                 **settings)


CASES = [
    build("acq_l1_basic", coh_log2=3, noncoh=1, hyp=100.5, res_freq=40.0, cn0=45.0),
    build("acq_l1_rate", coh_log2=5, noncoh=3, hyp=37.5, res_freq=20.0, res_rate=150.0,
          rate_step_hz=150.0, pred_rate=40.0, mf_shift=1, cn0=42.0, seed=2, switch_ms=61,
          switch_doppler=1505.44, switch_rate=40.0, jerk=2000),
    build("acq_l1_long", coh_log2=7, noncoh=0, hyp=411.5, res_freq=3.0, res_rate=-4.0,
          rate_step_hz=4.0, cn0=38.0, data=1, assist=1, mf_shift=2, seed=4),
    build("acq_l1_boc", coh_log2=3, noncoh=1, hyp=250.0, code_kind=1, code_len=4092, boc=1,
          res_freq=-60.0, seed=5, cn0=45.0, map_en=1),
    build("acq_l1_assist_shift", coh_log2=4, noncoh=1, hyp=60.5, data=1, assist=1,
          sym_shift=1, res_freq=10.0, seed=3, cn0=45.0),
    build("acq_l1_strong", coh_log2=3, noncoh=0, hyp=20.5, res_freq=0.0, cn0=62.0, seed=6,
          map_en=1),
    build("acq_l5_basic", band=1, build_l5=1, coh_log2=3, noncoh=0, hyp=200.5, code_kind=1,
          res_freq=70.0, seed=9, mf_shift=2, sec_len=10, feed_gap=5),
    build("acq_l5_rate", band=1, build_l5=1, coh_log2=4, noncoh=0, hyp=480.5, code_kind=1,
          res_freq=-25.0, res_rate=-90.0, rate_step_hz=60.0, seed=11, mf_shift=2, feed_gap=5,
          boc=0, cn0=44.0),
    sweep_case("acq_sweep_l1_ca_mid", "l1_ca", "n8m4", True, True, True, seed=31),
    sweep_case("acq_sweep_l1_boc_on", "l1_boc", "n8m4", False, False, False, seed=32),
    sweep_case("acq_sweep_l1_boc_mid", "l1_boc", "n8m4", True, True, True, seed=33),
    sweep_case("acq_sweep_l5_on", "l5", "n8m2", False, False, False, seed=34),
    sweep_case("acq_sweep_l5_mid", "l5", "n8m2", True, True, True, seed=35),
    sweep_case("acq_sweep_l1_long_mid", "l1_ca", "n128", True, True, True, seed=36),
    # C_S less than half a code step after an epoch, so the slot's code starts
    # in the previous period (secondary index 9, symbol position 19 of symbol -1)
    build("acq_l5_epoch_start", band=1, build_l5=1, coh_log2=3, noncoh=0, hyp=40.0, code_kind=1,
          code_chip=0, code_frac_chips=0.05, sec_len=10, res_freq=20.0, seed=14, mf_shift=2,
          feed_gap=5),
    build("acq_l1_epoch_assist", coh_log2=5, noncoh=0, hyp=100.5, code_chip=0, code_frac_chips=0.01,
          data=1, assist=1, base_periods=4001, res_freq=-15.0, seed=17, cn0=45.0),
    build("acq_mix_l5", band=1, build_l5=1, slot=0, coh_log2=3, noncoh=0, hyp=10.5,
          code_kind=1, res_freq=30.0, seed=12, mf_shift=2, feed_gap=5),
    build("acq_mix_l1", band=0, build_l5=1, slot=1, coh_log2=3, noncoh=0, hyp=300.5,
          res_freq=-30.0, seed=13, feed_gap=10, map_en=1),
    # bin word 1,000 and rate word 12,345 are too small for any code drift
    # (D_f = D_r = 0), so every rate and bin starts from delta 0
    build("acq_l1_drift_zero", slot=1, coh_log2=3, noncoh=0, hyp=100.5, code_kind=1,
          code_len=300, code_chip=100, bin_hz=1000 * (FS_BAND / 2) / 2 ** 48,
          rate_step_hz=12345 * (FS_BAND / 2) ** 2 / 2 ** 72, seed=19, cn0=48.0, map_en=1),
]


# Long searches for the cpg_acqpost testbench, whose partial sums and expected
# results dv/model/acq_drift.py writes when the test runs. The L5 bin spacing
# puts bin 14 at 400 Hz.
DRIFT_CASES = [
    build("acq_drift_l5", band=1, build_l5=1, coh_log2=3, noncoh=63, bin_hz=400.0 / 6,
          rate_step_hz=100.0, res_freq=400.0, hyp=100.0, code_kind=1, code_frac_chips=0.125,
          cn0=38.0, mf_shift=2, seed=41, feed_gap=5),
    build("acq_drift_l1_long", band=0, coh_log2=7, noncoh=63, rate_step_hz=30.0,
          res_freq=2 * 500.0 / 128, res_rate=30.0, hyp=100.0, code_frac_chips=0.025, cn0=30.0,
          mf_shift=2, seed=42),
]


def expect(path_case, path_expect):
    case, partial, det = acq_detector.run_case(path_case)
    fixed = acq_fixed.post(case, partial)
    with open(path_expect, "w") as handle:
        handle.write("# detector and bit-exact record fields of %s, generated by "
                     "dv/model/acq_cases.py\n" % os.path.basename(path_case))
        handle.write("det_stat_mdb %d\n" % int(round(10000 * math.log10(det["statistic"]))))
        handle.write("det_hyp %d\ndet_bin %d\ndet_rate %d\n" % (det["hyp"], det["bin"],
                                                                det["rate"]))
        handle.write("fix_floor %d\nfix_sat_mf %d\nfix_sat_cell %d\n" % (
            fixed["floor"], fixed["sat_mf"], fixed["sat_cell"]))
        for k, (power, index) in enumerate(fixed["peaks"]):
            handle.write("fix_peak_power%d %d\nfix_peak_index%d %d\n" % (k, power, k, index))
    return det, fixed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(__file__), "..", "tests",
                                                      "cases"))
    parser.add_argument("--only", default="")
    options = parser.parse_args()
    for name, case in CASES + DRIFT_CASES:
        if options.only and name not in options.only.split(","):
            continue
        path_case = os.path.join(options.out, name + ".case")
        acq_scenario.write_case(path_case, case, name)
        if (name, case) in DRIFT_CASES:
            print("%-22s case only, for the cpg_acqpost testbench" % name)
            continue
        det, fixed = expect(path_case, os.path.join(options.out, name + ".expect"))
        stat_fixed = fixed["peaks"][0][0] / max(1, fixed["floor"])
        print("%-22s detector %.2f dB at (%d, %d, %d), bit-exact model %.2f dB" % (
            name, 10 * math.log10(det["statistic"]), det["hyp"], det["bin"], det["rate"],
            10 * math.log10(max(stat_fixed, 1e-9))))


if __name__ == "__main__":
    main()
