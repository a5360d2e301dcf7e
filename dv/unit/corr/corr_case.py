#!/usr/bin/env python3
"""Writes correlator lane cases: stimulus and expected dumps and snapshots.

The expected values come from a direct implementation of the NCO rules and the lane
rules written in the interface documents, sample by sample with Python integers.
"""

import argparse
import math
import random
import sys

BLOCK = 1024
LAG = 31
M32 = (1 << 32) - 1
M40 = (1 << 40) - 1
M64 = (1 << 64) - 1
M96 = (1 << 96) - 1
ACC_MASK = (1 << 36) - 1

CMD_NONE, CMD_START, CMD_STOP = 0, 1, 2

DF_INVALID, DF_PARTIAL, DF_OVERRUN, DF_LATE_CORR, DF_SEG_LATE, DF_SEC_CHIP, DF_BAND = range(7)
SF_VALID, SF_INVALID_BLOCK, SF_SEG_LATE, SF_LATE_CORR = range(4)

COS = [round(31 * math.cos(2 * math.pi * (k + 0.5) / 64)) for k in range(64)]
SIN = [round(31 * math.sin(2 * math.pi * (k + 0.5) / 64)) for k in range(64)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def pack(fields):
    """fields: list of (value, lsb, width)."""
    word = 0
    for value, lsb, width in fields:
        word |= (value & ((1 << width) - 1)) << lsb
    return word


# ---------------------------------------------------------------------------
# Records in the formats of the shared definitions
# ---------------------------------------------------------------------------
def nco_state(s):
    return pack([
        (s["P"], 0, 96), (s["Fp"], 96, 64), (s["Fo"], 160, 64), (s["Rp"], 224, 64),
        (s["Ro"], 288, 64), (s["J"], 352, 32), (s["Gseg"], 384, 32), (s["Gdll"], 416, 32),
        (s["frac"], 448, 40), (s["chip"], 488, 14), (s["period"], 502, 32),
        (s["sec"], 534, 11), (s["pn"], 545, 23)])


def command_word(seq, run, kind, block, state=None):
    word = pack([(seq, 0, 8), (run, 8, 8), (kind, 16, 2), (block, 18, 32)])
    if state is not None:
        word |= nco_state(state) << 50
    return word


def correction_word(seq, run, block, d_freq, d_rate, d_code):
    return pack([(seq, 0, 8), (run, 8, 8), (block, 16, 32), (d_freq, 48, 64),
                 (d_rate, 112, 48), (d_code, 160, 32)])


def segment_word(start, freq, rate, jerk, code):
    return pack([(start, 0, 64), (freq, 64, 64), (rate, 128, 64), (jerk, 192, 32),
                 (code, 224, 32)])


def tcfg_word(code_len, sec_len, boc, band, kaid, g_nom):
    return pack([(code_len, 0, 14), (sec_len, 14, 12), (boc, 26, 1), (band, 27, 1),
                 (kaid, 32, 32), (g_nom, 64, 40)])


def dump_word(acc, channel, run, period, index, flags, offset):
    word = 0
    for n, value in enumerate(acc):
        word |= (value & ACC_MASK) << (36 * n)
    freq_o, rate_o, code_dll = offset
    return word | pack([(channel, 432, 6), (run, 438, 8), (period, 446, 32), (index, 478, 64),
                        (index >> 10, 542, 32), (flags, 574, 18), (freq_o, 592, 64),
                        (rate_o, 656, 64), (code_dll, 720, 32)])


def snap_word(channel, flags, epoch, period, chip, frac, cycles, carrier, freq, rate):
    return pack([(channel, 0, 6), (flags, 6, 10), (epoch, 16, 32), (period, 48, 32),
                 (chip, 80, 16), (frac, 96, 32), (cycles, 128, 32), (carrier, 160, 32),
                 (freq, 192, 32), (rate, 224, 32)])


# ---------------------------------------------------------------------------
# Channel model
# ---------------------------------------------------------------------------
class Target:
    def __init__(self, code_len, sec_len, boc, kaid, g_nom, code, sec_code):
        self.code_len = code_len
        self.sec_len = sec_len
        self.boc = boc
        self.kaid = kaid
        self.g_nom = g_nom
        self.code = code          # list of bits, length code_len
        self.sec_code = sec_code  # list of bits, length sec_len


class Channel:
    """One channel of a lane, driven block by block in turn order."""

    def __init__(self, ch, band, target, spacing):
        self.ch = ch
        self.band = band
        self.target = target
        self.d1, self.d2 = spacing
        self.weight = 128 if band else 640
        self.running = False
        self.run = 0
        self.cmd_seq = 0
        # SEQ and due block of the last entry applied from each parity, None when none in this run
        self.corr_last = [None, None]
        self.start_late = False
        # per-sample streams of the current life, indexed by sample
        self.replica = {}
        self.carrier = {}
        self.pn = 1
        self.start_sample = None
        self.stop_sample = None
        self.next_point = None
        self.acc = [0] * 12
        self.dump_flags = 0
        self.partial = False
        self.epochs = []          # pending [index, period, sec_bit, offset part]
        self.flag_marks = {}      # sample -> flag bits from the block start
        self.block_flags = {}     # block -> (invalid)
        self.dumps = []
        self.snaps = []

    # ---- NCO ---------------------------------------------------------------
    def freq(self):
        return signed(self.Fp + self.Fo, 64)

    def recompute_g(self):
        product = self.freq() * self.target.kaid
        self.G = (self.target.g_nom + (product >> 62) + signed(self.Gseg, 32) +
                  signed(self.Gdll, 32)) & M40

    def replica_value(self):
        t = self.target
        total = self.frac + (self.G >> 1)
        ch = (self.chip + (total >> 40)) % t.code_len
        f = total & M40

        def c(i):
            return -1 if t.code[i % t.code_len] else 1
        if t.boc:
            if f >= 1 << 39:
                f1, a, b = f - (1 << 39), c(ch), -c(ch)
            else:
                f1, a, b = f, -c(ch - 1), c(ch)
        else:
            f1, a, b = f, c(ch - 1), c(ch)
        if f1 < self.G and a != b:
            w = min(32, (f1 * self.weight + (1 << 39)) >> 40)
            return a * (32 - w) + b * w
        return 32 * b

    def offset(self):
        return (self.Fo, self.Ro, self.Gdll)

    def step(self, m):
        """Step from sample m to m + 1; returns an epoch record or None.

        An epoch on a block's first sample gets its offset part after that block's
        correction, so it is left open here.
        """
        self.P = (self.P + self.freq()) & M96
        self.Fp = signed(self.Fp + (signed(self.Rp, 64) >> 8), 64)
        self.Fo = signed(self.Fo + (signed(self.Ro, 64) >> 8), 64)
        x = (self.chip << 40) + self.frac + self.G
        epoch = None
        if x >= self.target.code_len << 40:
            x -= self.target.code_len << 40
            ended = self.sec
            bit = self.target.sec_code[ended] if self.target.sec_len else 0
            epoch = [m + 1, self.period, bit, None]
            self.period = (self.period + 1) & M32
            if self.target.sec_len:
                self.sec = (self.sec + 1) % self.target.sec_len
        self.chip, self.frac = x >> 40, x & M40
        if epoch is not None and (m + 1) % BLOCK != 0:
            epoch[3] = self.offset()
        return epoch

    def load_state(self, s):
        self.P = s["P"] & M96
        self.Fp, self.Fo = signed(s["Fp"], 64), signed(s["Fo"], 64)
        self.Rp, self.Ro = signed(s["Rp"], 64), signed(s["Ro"], 64)
        self.J = signed(s["J"], 32)
        self.Gseg, self.Gdll = signed(s["Gseg"], 32), signed(s["Gdll"], 32)
        self.frac, self.chip, self.period = s["frac"], s["chip"], s["period"]
        self.sec = s["sec"]

    def snapshot(self, m, number, flags):
        t = self.target
        if self.band:
            period, chip, frac = self.period, self.chip, self.frac >> 8
            carrier = (self.P >> 32) & M64
        else:
            total = (self.chip << 42) + (self.frac << 2) - self.G
            period = self.period
            chip_total = total >> 42
            frac = (total & ((1 << 42) - 1)) >> 10
            if chip_total < 0:
                chip_total += t.code_len
                period = (period - 1) & M32
            chip = chip_total
            carrier = ((4 * signed(self.P, 96) - self.freq()) >> 34) & M64
        self.snaps.append(snap_word(self.ch, flags, number, period, chip, frac,
                                    carrier >> 32, carrier & M32, (self.freq() >> 32) & M32,
                                    self.G >> 8))

    # ---- correlation ---------------------------------------------------------
    def correlate_until(self, end, samples, block_valid):
        """Correlate samples from next_point up to end - 1."""
        while self.next_point is not None and self.next_point < end:
            m = self.next_point
            self.next_point += 1
            if self.epochs and self.epochs[0][0] == m:
                self.close_dump(*self.epochs.pop(0))
            if self.stop_sample is not None and m >= self.stop_sample:
                continue
            i, q = samples[m]
            k = self.carrier[m]
            iw = i * COS[k] + q * SIN[k]
            qw = q * COS[k] - i * SIN[k]
            taps = [self.rep(m + self.d2), self.rep(m + self.d1), self.rep(m),
                    self.rep(m - self.d1), self.rep(m - self.d2),
                    -32 if (self.pn >> 22) & 1 else 32]
            self.pn = ((self.pn << 1) & ((1 << 23) - 1)) | (((self.pn >> 22) ^ (self.pn >> 17)) & 1)
            for n, tap in enumerate(taps):
                self.acc[2 * n] += iw * tap
                self.acc[2 * n + 1] += qw * tap
            if not block_valid.get(m >> 10, False):
                self.dump_flags |= 1 << DF_INVALID
            self.dump_flags |= self.flag_marks.get(m, 0)

    def rep(self, m):
        if m < self.start_sample:
            return 0
        if self.stop_sample is not None and m >= self.stop_sample:
            return 0
        return self.replica[m]

    def close_dump(self, index, period, bit, offset):
        flags = self.dump_flags
        if self.partial:
            flags |= 1 << DF_PARTIAL
        if bit:
            flags |= 1 << DF_SEC_CHIP
        if self.band:
            flags |= 1 << DF_BAND
        sign = -1 if bit else 1
        acc = [(sign * a) & ACC_MASK for a in self.acc]
        self.dumps.append((index, dump_word(acc, self.ch, self.run, period, index, flags, offset)))
        self.acc = [0] * 12
        self.dump_flags = 0
        self.partial = False


class Lane:
    """Runs the lane rules for one lane's channels over a range of blocks."""

    def __init__(self, band, channels, case):
        self.band = band
        self.channels = channels
        self.case = case

    def visible(self, entries, k):
        best = None
        for vis, value in entries:
            if vis <= k:
                best = value
        return best

    def run_block(self, k):
        case = self.case
        for chan in self.channels:
            ch = chan.ch
            cmd = self.visible(case.mbox.get(ch, []), k)
            apply_start = apply_stop = False
            if cmd is not None and cmd["seq"] != chan.cmd_seq and cmd["kind"] in (CMD_START, CMD_STOP):
                if signed(cmd["block"] - k, 32) <= 0:
                    chan.cmd_seq = cmd["seq"]
                    if cmd["kind"] == CMD_START:
                        apply_start = True
                    elif chan.running:
                        apply_stop = True
            if apply_stop:
                chan.stop_sample = BLOCK * k
                chan.correlate_until(BLOCK * k, case.samples, case.block_valid)
                chan.epochs = []
                chan.next_point = None
                chan.running = False
                continue
            if apply_start:
                # anything of the old run not yet sent is dropped
                chan.running = True
                chan.run = cmd["run"]
                chan.start_late = (k != cmd["block"])
                chan.load_state(cmd["state"])
                chan.corr_last = [None, None]
                chan.start_sample = BLOCK * k
                chan.stop_sample = None
                chan.next_point = BLOCK * k
                chan.replica, chan.carrier = {}, {}
                chan.pn = cmd["state"]["pn"] or 1
                chan.acc = [0] * 12
                chan.dump_flags = 0
                chan.partial = True
                chan.epochs = []
                chan.flag_marks = {}
            if not chan.running:
                continue
            self.run_turn(chan, k, apply_start)

    def run_turn(self, chan, k, started):
        case = self.case
        ch = chan.ch
        base = BLOCK * k
        marks = 0
        if not started:
            chan.Rp = signed(chan.Rp + chan.J, 64)
            parity = k & 1
            entries = [(vis, c) for vis, c in case.ctab.get(ch, []) if c["block"] & 1 == parity]
            corr = self.visible(entries, k)
            if (corr is not None and corr["run"] == chan.run and
                    (corr["seq"] & 0xFF, corr["block"] & M32) != chan.corr_last[parity] and
                    signed(corr["block"] - k, 32) <= 0):
                chan.Fo = signed(chan.Fo + corr["dF"], 64)
                chan.Ro = signed(chan.Ro + corr["dR"], 64)
                chan.Gdll = signed(chan.Gdll + corr["dG"], 32)
                chan.corr_last[parity] = (corr["seq"] & 0xFF, corr["block"] & M32)
                case.applied.append((ch, k, corr["seq"]))
                if k != corr["block"]:
                    marks |= 1 << DF_LATE_CORR
                    case.count_late_corr += 1
        switch_at = None
        seg = None
        queue = case.seg.get(ch, [])
        if queue and queue[0][0] <= k:
            seg = queue[0][1]
            start = seg["start"] if self.band else seg["start"] >> 1
            if start < base + BLOCK:
                queue.pop(0)
                if start < base:
                    switch_at = base
                    marks |= 1 << DF_SEG_LATE
                    case.count_seg_late += 1
                else:
                    switch_at = start
        chan.flag_marks[base] = marks
        # an epoch on this block's first sample reports the offset part after step 1
        for epoch in chan.epochs:
            if epoch[0] == base:
                epoch[3] = chan.offset()
        meta_epoch = case.epochs.get(k)
        for m in range(base, base + BLOCK):
            if m == switch_at:
                chan.Fp, chan.Rp = signed(seg["F"], 64), signed(seg["R"], 64)
                chan.J, chan.Gseg = signed(seg["J"], 32), signed(seg["G"], 32)
            if m == base or m == switch_at:
                chan.recompute_g()
            chan.replica[m] = chan.replica_value()
            chan.carrier[m] = (chan.P >> 58) & 63
            if meta_epoch is not None and meta_epoch[0] == m:
                flags = 1 << SF_VALID
                if not case.block_valid.get(k, False):
                    flags |= 1 << SF_INVALID_BLOCK
                if marks & (1 << DF_SEG_LATE):
                    flags |= 1 << SF_SEG_LATE
                if marks & (1 << DF_LATE_CORR):
                    flags |= 1 << SF_LATE_CORR
                chan.snapshot(m, meta_epoch[1], flags)
            epoch = chan.step(m)
            if epoch is not None:
                chan.epochs.append(epoch)
        ndumps = len(chan.dumps)
        chan.correlate_until(base + BLOCK - LAG, case.samples, case.block_valid)
        # the loop's answer to each new dump, visible from the next turn on
        for index, _ in chan.dumps[ndumps:]:
            case.on_dump(chan, index, k)
        # forget old samples
        for m in [m for m in chan.replica if m < base - 2 * LAG]:
            del chan.replica[m]
            chan.carrier.pop(m, None)


# ---------------------------------------------------------------------------
# Cases
# ---------------------------------------------------------------------------
class Case:
    def __init__(self, name, seed, band=0):
        self.name = name
        self.rng = random.Random(seed)
        self.band = band
        self.first_block = 40
        self.blocks = 12
        self.sample_cycles = 18
        self.lanes = [0]
        self.mbox = {}
        self.ctab = {}
        self.seg = {}
        self.seg_all = {}
        self.targets = {}
        self.spacing = {}
        self.epochs = {}
        self.invalid_blocks = set()
        self.missing = set()
        self.triggers = {}
        self.trigger_log = []
        self.count_late_corr = 0
        self.count_seg_late = 0
        self.stall = []
        self.expect_overrun = False
        self.budget = 0
        self.sample_seed = self.rng.getrandbits(31) | 1
        self.break_after = None
        self.restart_block = None
        self.restart_blocks = 0
        self.expect_dumps = []
        self.applied = []
        self.expect_applied = None

    # ---- configuration helpers ----------------------------------------------
    def lane_channels(self, lane):
        if lane < 2:
            return list(range(12 * lane, 12 * lane + 12))
        return list(range(24 + 6 * (lane - 2), 24 + 6 * (lane - 1)))

    def add_target(self, ch, code_len=1023, sec_len=0, boc=0, g_nom=None, kaid=None):
        rng = self.rng
        if g_nom is None:
            g_nom = (1 << 40) // 20 if self.band == 0 else (1 << 40) // 4
        if kaid is None:
            kaid = round((1 << 38) / (1540 if self.band == 0 else 115))
        assert 0 <= kaid <= M32, "carrier aiding ratio does not fit its field"
        code = [rng.getrandbits(1) for _ in range(code_len)]
        sec = [rng.getrandbits(1) for _ in range(sec_len)]
        self.targets[ch] = Target(code_len, sec_len, boc, kaid, g_nom, code, sec)
        self.spacing.setdefault(ch, (10, 20) if self.band == 0 else (2, 4))

    def start(self, ch, vis, block, seq, run, state):
        self.mbox.setdefault(ch, []).append(
            (vis, {"seq": seq, "run": run, "kind": CMD_START, "block": block, "state": state}))

    def stop(self, ch, vis, block, seq):
        self.mbox.setdefault(ch, []).append(
            (vis, {"seq": seq, "run": 0, "kind": CMD_STOP, "block": block, "state": None}))

    def correction(self, ch, vis, seq, run, block, dF, dR, dG):
        self.ctab.setdefault(ch, []).append(
            (vis, {"seq": seq, "run": run, "block": block, "dF": dF, "dR": dR, "dG": dG}))

    def segment(self, ch, vis, start, F, R, J, G):
        entry = (vis, {"start": start, "F": F, "R": R, "J": J, "G": G})
        self.seg.setdefault(ch, []).append(entry)
        self.seg_all.setdefault(ch, []).append(entry)

    def on_dump(self, chan, index, turn):
        """A correction the testbench writes when it receives a dump."""
        plan = self.triggers.get(chan.ch)
        if not plan:
            return
        seq, run, dF, dR, dG = plan.pop(0)
        due = (index >> 10) + 2
        self.trigger_log.append((chan.ch, seq))
        self.ctab.setdefault(chan.ch, []).append(
            (turn + 1, {"seq": seq, "run": run, "block": due, "dF": dF, "dR": dR, "dG": dG}))

    # ---- samples and model run -------------------------------------------------
    def stream_indices(self):
        """Sample indices in the order the testbench plays them."""
        if self.break_after is None:
            return list(range(self.first_block * BLOCK, (self.first_block + self.blocks) * BLOCK))
        return (list(range(self.first_block * BLOCK, (self.break_after + 1) * BLOCK)) +
                list(range(self.restart_block * BLOCK,
                           (self.restart_block + self.restart_blocks) * BLOCK)))

    def make_samples(self):
        """Samples from xorshift32, the same sequence the testbench plays."""
        self.samples = {}
        self.block_valid = {}
        state = self.sample_seed
        for m in self.stream_indices():
            state ^= (state << 13) & M32
            state ^= state >> 17
            state ^= (state << 5) & M32
            ok = m not in self.missing and (m >> 10) not in self.invalid_blocks
            nibble = [((state >> (4 * b)) & 15) - 8 for b in range(4)]
            if not ok:
                i = q = 0
            elif self.band == 0:
                i = 2 * nibble[0] + 1 + 2 * nibble[1] + 1
                q = 2 * nibble[2] + 1 + 2 * nibble[3] + 1
            else:
                i = 2 * nibble[0] + 1
                q = 2 * nibble[2] + 1
            self.samples[m] = (i, q)
            self.block_valid[m >> 10] = self.block_valid.get(m >> 10, True) and ok

    def run_model(self):
        self.make_samples()
        seg_saved = {ch: list(q) for ch, q in self.seg.items()}
        self.lane_models = {}
        for lane in self.lanes:
            chans = [Channel(ch, self.band, self.targets[ch], self.spacing[ch])
                     for ch in self.lane_channels(lane) if ch in self.targets]
            self.lane_models[lane] = Lane(self.band, chans, self)
        if self.break_after is None:
            # the last two blocks only run partly in the testbench
            blocks = range(self.first_block, self.first_block + self.blocks - 2)
        else:
            blocks = range(self.first_block, self.break_after + 1)
        for k in blocks:
            for lane in self.lanes:
                self.lane_models[lane].run_block(k)
        if self.break_after is not None:
            # a time break stops every channel and drops what is not yet sent
            for lane in self.lanes:
                for chan in self.lane_models[lane].channels:
                    chan.running = False
                    chan.epochs = []
                    chan.next_point = None
            for k in range(self.restart_block, self.restart_block + self.restart_blocks - 2):
                for lane in self.lanes:
                    self.lane_models[lane].run_block(k)
            self.last_block = self.restart_block + self.restart_blocks - 3
        else:
            self.last_block = self.first_block + self.blocks - 3
        self.seg = seg_saved

    # ---- output ----------------------------------------------------------------
    def write(self, path):
        out = []
        w = out.append
        w("# written by dv/unit/corr/corr_case.py")
        w("case %s" % self.name)
        w("band %d" % self.band)
        w("first_block %d" % self.first_block)
        w("blocks %d" % self.blocks)
        w("last_block %d" % self.last_block)
        w("sample_cycles %d" % self.sample_cycles)
        w("lanes %s" % " ".join(str(l) for l in self.lanes))
        w("budget %d" % self.budget)
        if self.break_after is not None:
            w("break %d %d %d" % (self.break_after, self.restart_block, self.restart_blocks))
        w("expect_overrun %d" % int(self.expect_overrun))
        w("count_late_corr %d" % self.count_late_corr)
        w("count_seg_late %d" % self.count_seg_late)
        for start, end in self.stall:
            w("stall %d %d" % (start, end))
        for ch in sorted(self.targets):
            t = self.targets[ch]
            w("tcfg %d %032x" % (ch, tcfg_word(t.code_len, t.sec_len, t.boc, self.band, t.kaid,
                                               t.g_nom)))
            w("spacing %d %d %d" % (ch, self.spacing[ch][0], self.spacing[ch][1]))
            for n in range((t.code_len + 63) // 64):
                word = sum(b << i for i, b in enumerate(t.code[64 * n:64 * n + 64]))
                w("code %d 0 %d %016x" % (ch, n, word))
            for n in range((t.sec_len + 63) // 64):
                word = sum(b << i for i, b in enumerate(t.sec_code[64 * n:64 * n + 64]))
                w("code %d 1 %d %016x" % (ch, n, word))
        for ch, entries in sorted(self.mbox.items()):
            for vis, c in entries:
                w("mbox %d %d %0160x" % (ch, vis, command_word(c["seq"], c["run"], c["kind"],
                                                               c["block"], c["state"])))
        for ch, entries in sorted(self.ctab.items()):
            for vis, c in entries:
                if (ch, c["seq"]) in [(a, b) for a, b in self.trigger_log]:
                    continue
                w("ctab %d %d %048x" % (ch, vis, correction_word(c["seq"], c["run"], c["block"],
                                                                c["dF"], c["dR"], c["dG"])))
        for ch, plan in sorted(self.trigger_plan.items()):
            for seq, run, dF, dR, dG in plan:
                w("trigger %d %048x" % (ch, correction_word(seq, run, 0, dF, dR, dG)))
        for ch, entries in sorted(self.seg_all.items()):
            for vis, s in entries:
                w("seg %d %d %064x" % (ch, vis, segment_word(s["start"], s["F"], s["R"], s["J"],
                                                             s["G"])))
        order = {m >> 10: n for n, m in enumerate(self.stream_indices()[::BLOCK])}
        for k, (index, number) in sorted(self.epochs.items(), key=lambda e: order.get(e[0], 0)):
            w("epoch %d %d" % (index, number))
        for lane in self.lanes:
            for chan in self.lane_models[lane].channels:
                w("status %d %d %d %d %d" % (chan.ch, int(chan.running), chan.run, chan.cmd_seq,
                                             int(chan.start_late)))
                for _, word in chan.dumps:
                    w("dump %d %0188x" % (chan.ch, word))
                for word in chan.snaps:
                    w("snap %d %064x" % (chan.ch, word))
        w("samples %d" % self.sample_seed)
        for m in sorted(self.missing):
            w("missing %d" % m)
        for k in sorted(self.invalid_blocks):
            w("invalid_block %d" % k)
        w("end")
        with open(path, "w") as handle:
            handle.write("\n".join(out) + "\n")


# ---------------------------------------------------------------------------
# NCO helpers for building scenarios
# ---------------------------------------------------------------------------
def base_state(rng, g_state=None):
    s = {"P": rng.getrandbits(96), "Fp": signed(rng.getrandbits(40), 64) - (1 << 39),
         "Fo": signed(rng.getrandbits(30), 64) - (1 << 29), "Rp": rng.getrandbits(20),
         "Ro": 0, "J": rng.randint(-1000, 1000) & M32, "Gseg": 0, "Gdll": 0,
         "frac": rng.getrandbits(40), "chip": rng.randint(0, 1000), "period": rng.getrandbits(20),
         "sec": 0, "pn": rng.getrandbits(23)}
    if g_state:
        s.update(g_state)
    return {k: (v & ((1 << 96) - 1)) for k, v in s.items()}


def probe_epochs(case, ch, state, block, blocks):
    """Code epochs of a channel started at a block with no events besides jerk."""
    chan = Channel(ch, case.band, case.targets[ch], case.spacing[ch])
    chan.load_state(state)
    found = []
    for k in range(block, block + blocks):
        chan.Rp = signed(chan.Rp + chan.J, 64) if k != block else chan.Rp
        chan.recompute_g()
        for m in range(BLOCK * k, BLOCK * k + BLOCK):
            epoch = chan.step(m)
            if epoch:
                found.append(epoch[0])
    return found


def place_epoch(case, ch, state, block, target_sample, blocks):
    """Adjusts the starting code phase so a code epoch falls on target_sample."""
    for _ in range(40):
        epochs = probe_epochs(case, ch, state, block, blocks)
        hit = [e for e in epochs if abs(e - target_sample) < 5000]
        if target_sample in epochs:
            return state
        if not hit:
            raise SystemExit("no epoch near %d" % target_sample)
        shift = hit[0] - target_sample
        g = case.targets[ch].g_nom
        total = (state["chip"] << 40) + state["frac"] + shift * g
        length = case.targets[ch].code_len << 40
        total %= length
        state["chip"], state["frac"] = total >> 40, total & M40
    raise SystemExit("could not place an epoch on %d" % target_sample)


# ---------------------------------------------------------------------------
# Scenarios
# ---------------------------------------------------------------------------
def random_lane(case, rng):
    """Six channels of one lane with random commands, corrections and segments."""
    case.blocks = 18
    case.sample_cycles = 8 if case.band == 0 else 9
    case.lanes = [0] if case.band == 0 else [2]
    first = case.first_block
    last = first + case.blocks - 3
    channels = rng.sample(case.lane_channels(case.lanes[0]), 6)
    for ch in channels:
        boc = rng.random() < 0.3
        code_len = rng.choice([1023, 2046, 4092])
        sec_len = rng.choice([0, 0, 4, 20, 100])
        period = rng.randint(1200, 3000)
        case.add_target(ch, code_len=code_len, sec_len=sec_len, boc=int(boc),
                        g_nom=(code_len << 40) // period)
        d1 = rng.randint(1, 15)
        case.spacing[ch] = (d1, rng.randint(d1 + 1, 31))
        seq, run = 0, rng.randint(1, 200)
        block = first + rng.randint(1, 3)
        while block < last - 2:
            seq += 1
            run = run % 255 + 1
            vis = block - rng.choice([0, 1, 1, 2]) if rng.random() < 0.8 else block + 1
            case.start(ch, max(first, vis), block, seq, run,
                       base_state(rng, {"sec": rng.randint(0, max(sec_len - 1, 0))}))
            started = max(block, vis)
            end = min(last - 1, started + rng.randint(3, 9))
            # corrections: on time, late, and one of another run
            for _ in range(rng.randint(0, 3)):
                due = rng.randint(started + 1, end)
                vis_c = due - rng.choice([0, 1, 2]) if rng.random() < 0.7 else due + 1
                if vis_c > end:
                    continue
                run_c = run if rng.random() < 0.8 else (run % 255) + 1
                case.correction(ch, max(vis_c, started), rng.randint(1, 255), run_c, due,
                                rng.getrandbits(36) - (1 << 35), rng.getrandbits(24) - (1 << 23),
                                rng.randint(-50000, 50000))
            # segments in the run, one a block at most, some fetched late
            k = started + 1
            while k < end:
                k += rng.randint(1, 3)
                if k >= end:
                    break
                switch = k * BLOCK + rng.randint(0, BLOCK - 1)
                vis_s = k if rng.random() < 0.75 else k + 1
                if vis_s >= end:
                    break
                start_count = switch if case.band else 2 * switch
                case.segment(ch, vis_s, start_count, rng.getrandbits(38) - (1 << 37),
                             rng.getrandbits(30) - (1 << 29), rng.randint(-500, 500),
                             rng.randint(-200000, 200000))
                k = vis_s
            if rng.random() < 0.5 or end >= last - 3:
                break
            seq += 1
            case.stop(ch, end, end, seq)
            block = end + rng.randint(1, 3)
    case.missing = {first * BLOCK + rng.randint(0, case.blocks * BLOCK - 1) for _ in range(5)}


def scenario(name, seed):
    if name[-1].isdigit() and "random" in name:
        seed = int(name.split("_")[-1])
    case = Case(name, seed, band=1 if name.startswith("l5_") else 0)
    rng = case.rng
    case.trigger_plan = {}

    if name == "basic":
        case.blocks = 14
        case.sample_cycles = 3
        case.add_target(0, g_nom=(1023 << 40) // 2200)
        case.add_target(7, code_len=2046, sec_len=100, boc=1, g_nom=(2046 << 40) // 2500)
        case.start(0, 40, 41, 1, 3, base_state(rng))
        case.start(7, 40, 42, 1, 5, base_state(rng, {"sec": 98}))
        case.epochs = {43: (43 * BLOCK + 300, 7), 47: (47 * BLOCK + 1, 8)}
        case.missing = {45 * BLOCK + 17}

    elif name == "epoch_edges":
        # code epochs on the first and on the last sample of a block
        case.blocks = 14
        case.sample_cycles = 3
        case.add_target(0, code_len=1023, g_nom=(1023 << 40) // 2047 + 3)
        state = base_state(rng, {"Fp": 0, "Fo": 0, "Rp": 0, "J": 0})
        place_epoch(case, 0, state, 41, 43 * BLOCK, 12)
        epochs = probe_epochs(case, 0, state, 41, 12)
        assert any(e % BLOCK == BLOCK - 1 for e in epochs), epochs
        case.start(0, 40, 41, 1, 1, state)
        case.add_target(1, code_len=1023, sec_len=5)
        case.start(1, 40, 41, 1, 2, base_state(rng, {"sec": 3}))
        case.epochs = {44: (44 * BLOCK + 1023, 9), 47: (47 * BLOCK, 10)}

    elif name == "doppler_zero":
        # Doppler crosses zero in the block where the code wraps on the last sample
        case.blocks = 14
        case.sample_cycles = 2
        case.add_target(0, code_len=1023, g_nom=(1023 << 40) // 2100)
        rate = 1 << 52
        freq0 = -rate // 256 * (44 * BLOCK + 500 - 41 * BLOCK)
        state = base_state(rng, {"Fp": freq0 & M64, "Fo": 0, "Rp": rate, "Ro": 0, "J": 0})
        place_epoch(case, 0, state, 41, 44 * BLOCK + 1023, 12)
        case.start(0, 40, 41, 1, 1, state)

    elif name == "seg_code_meas":
        # a segment switch, a code epoch and a measurement epoch on one sample
        case.blocks = 14
        case.sample_cycles = 2
        case.add_target(0, code_len=1023, g_nom=(1023 << 40) // 2100)
        state = base_state(rng, {"J": 0, "Gseg": 0})
        hit = 44 * BLOCK + 517
        seg = {"F": (state["Fp"] + 12345678) & M64, "R": 777, "J": 5, "G": 100000}
        # place the epoch with the segment taken into account by probing the real model
        for _ in range(40):
            trial = Case("probe", 1)
            trial.targets, trial.spacing = case.targets, case.spacing
            trial.blocks, trial.first_block = 12, 40
            trial.mbox = {0: [(40, {"seq": 1, "run": 1, "kind": CMD_START, "block": 41,
                                    "state": dict(state)})]}
            trial.segment(0, 40, 2 * hit, seg["F"], seg["R"], seg["J"], seg["G"])
            trial.triggers = {}
            trial.run_model()
            idx = [d[0] for d in trial.lane_models[0].channels[0].dumps]
            if hit in idx:
                break
            near = [e for e in idx if abs(e - hit) < 3000]
            if not near:
                raise SystemExit("no epoch near the segment switch")
            total = (state["chip"] << 40) + state["frac"] + (near[0] - hit) * case.targets[0].g_nom
            total %= 1023 << 40
            state["chip"], state["frac"] = total >> 40, total & M40
        else:
            raise SystemExit("could not align the epoch with the switch")
        case.start(0, 40, 41, 1, 1, state)
        case.segment(0, 40, 2 * hit, seg["F"], seg["R"], seg["J"], seg["G"])
        case.epochs = {44: (hit, 21)}

    elif name == "corr_k2":
        # corrections written as dumps arrive, each applied at k + 2 exactly once
        case.blocks = 16
        case.sample_cycles = 3
        for ch in (0, 5):
            case.add_target(ch, code_len=1023, g_nom=(1023 << 40) // 2300)
            case.start(ch, 40, 41, 1, 4 + ch, base_state(rng))
            case.triggers[ch] = [(n + 1, 4 + ch, rng.getrandbits(40) - (1 << 39),
                                  rng.getrandbits(20), rng.randint(-9999, 9999))
                                 for n in range(6)]
        case.trigger_plan = {ch: list(p) for ch, p in case.triggers.items()}

    elif name == "stale_corr":
        # a correction of an earlier run is ignored after a restart
        case.blocks = 16
        case.sample_cycles = 2
        case.add_target(0, code_len=1023, g_nom=(1023 << 40) // 2300)
        case.start(0, 40, 41, 1, 1, base_state(rng))
        case.correction(0, 40, 5, 1, 43, 1 << 30, 99, 77)
        case.stop(0, 44, 45, 2)
        case.start(0, 46, 47, 3, 2, base_state(rng))
        case.correction(0, 50, 5, 2, 50, -(1 << 31), -5, -3)

    elif name == "due_wrap":
        # a correction due 2^31 blocks ahead is due by the sign rule, so it is applied late
        case.blocks = 10
        case.sample_cycles = 2
        case.add_target(0, code_len=1023, g_nom=(1023 << 40) // 2300)
        case.start(0, 40, 41, 1, 1, base_state(rng))
        case.correction(0, 43, 1, 1, 43 + (1 << 31), 1 << 33, 12345, 999)

    elif name == "cmd_due_wrap":
        # START and STOP seen first with their block 2^31 - 1, 2^31 and 2^31 + 1 ahead:
        # only the first is not due, the other two apply at once and late
        case.blocks = 12
        case.sample_cycles = 8
        for ch in range(6):
            case.add_target(ch, code_len=1023, g_nom=(1023 << 40) // 2300)
        for ch, ahead in ((0, -1), (1, 0), (2, 1)):
            case.start(ch, 43, 43 + (1 << 31) + ahead, 1, 2 + ch, base_state(rng))
        for ch, ahead in ((3, -1), (4, 0), (5, 1)):
            case.start(ch, 40, 41, 1, 2 + ch, base_state(rng))
            case.stop(ch, 44, 44 + (1 << 31) + ahead, 2)

    elif name == "late":
        # late START, late correction and late segment
        case.blocks = 14
        case.sample_cycles = 3
        case.add_target(0, code_len=1023, g_nom=(1023 << 40) // 2300)
        case.add_target(3, code_len=1023, g_nom=(1023 << 40) // 2300, boc=1)
        case.start(0, 42, 41, 1, 1, base_state(rng))
        case.start(3, 40, 41, 7, 9, base_state(rng))
        case.correction(0, 45, 1, 1, 44, 1 << 33, 12345, 999)
        case.correction(3, 44, 2, 9, 44, -(1 << 33), -12345, -999)
        case.segment(3, 46, 2 * (45 * BLOCK + 100), 1 << 36, 1 << 20, 17, 4000)
        case.segment(0, 44, 2 * (44 * BLOCK + 700), 1 << 35, 1 << 21, -17, -4000)
        case.epochs = {46: (46 * BLOCK + 10, 3)}

    elif name == "overrun":
        case.blocks = 16
        case.sample_cycles = 6
        for ch in range(4):
            case.add_target(ch, code_len=1023, g_nom=(1023 << 40) // 2300)
            case.start(ch, 40, 41, 1, 1, base_state(rng))
        case.stall = [(44 * BLOCK, 50 * BLOCK)]
        case.expect_overrun = True

    elif name == "l5_overrun":
        # an overrun on the second L5 lane, so its counter and interrupt are seen
        case.blocks = 16
        case.sample_cycles = 6
        case.lanes = [3]
        for ch in range(30, 34):
            case.add_target(ch, code_len=1023, g_nom=(1023 << 40) // 2300)
            case.start(ch, 40, 41, 1, 1, base_state(rng))
        case.stall = [(44 * BLOCK, 47 * BLOCK)]
        case.expect_overrun = True

    elif name == "budget":
        # every channel of both L1 lanes at the nominal sample rate
        case.blocks = 7
        case.sample_cycles = 0
        case.lanes = [0, 1]
        case.budget = 1
        for ch in range(24):
            boc = ch % 3 == 1
            sec = 20 if ch % 4 == 2 else 0
            case.add_target(ch, code_len=1023 if not boc else 4092, sec_len=sec, boc=int(boc),
                            g_nom=(1023 << 40) // 2100 if not boc else (4092 << 40) // 4500)
            case.start(ch, 40, 41, 1, ch + 1, base_state(rng, {"sec": 1 if sec else 0}))
        case.epochs = {43: (43 * BLOCK + 511, 4)}
        case.invalid_blocks = {44}

    elif name == "l5_basic":
        # both L5 lanes, BOC and a secondary code, a segment and a measurement epoch
        case.blocks = 14
        case.sample_cycles = 3
        case.lanes = [2, 3]
        case.add_target(24, code_len=1023, g_nom=(1023 << 40) // 2100)
        case.add_target(29, code_len=2046, sec_len=10, boc=1, g_nom=(2046 << 40) // 2600)
        case.add_target(31, code_len=1023, sec_len=4, g_nom=(1023 << 40) // 2200)
        case.start(24, 40, 41, 1, 2, base_state(rng))
        case.start(29, 40, 41, 3, 4, base_state(rng, {"sec": 9}))
        case.start(31, 41, 42, 1, 6, base_state(rng, {"sec": 2}))
        case.segment(31, 40, 45 * BLOCK + 333, 1 << 37, -(1 << 22), 3, -70000)
        case.correction(24, 44, 9, 2, 45, 1 << 34, 1 << 16, 4321)
        case.epochs = {44: (44 * BLOCK + 700, 11), 48: (48 * BLOCK + 1023, 12)}
        case.missing = {46 * BLOCK + 5, 46 * BLOCK + 6}

    elif name == "l5_budget":
        # every channel of both L5 lanes at the nominal sample rate
        case.blocks = 7
        case.sample_cycles = 0
        case.lanes = [2, 3]
        case.budget = 1
        for ch in range(24, 36):
            boc = ch % 3 == 1
            case.add_target(ch, code_len=1023 if not boc else 2046, sec_len=10 * (ch % 2),
                            boc=int(boc), g_nom=(1023 << 40) // 2100)
            case.start(ch, 40, 41, 1, ch, base_state(rng))
        case.epochs = {43: (43 * BLOCK + 100, 4)}

    elif name == "time_break":
        # a time break stops every channel, and the count starts again lower
        case.blocks = 6
        case.sample_cycles = 4
        case.lanes = [0, 1]
        case.break_after = 45
        case.restart_block = 20
        case.restart_blocks = 9
        for ch in (0, 3, 12):
            case.add_target(ch, code_len=1023, g_nom=(1023 << 40) // 2300)
            case.start(ch, 40, 41, 1, 1 + ch, base_state(rng))
        case.start(0, 20, 21, 2, 5, base_state(rng))
        case.start(12, 20, 22, 4, 6, base_state(rng))
        case.epochs = {42: (42 * BLOCK + 5, 1), 44: (44 * BLOCK + 900, 2),
                       23: (23 * BLOCK + 17, 3), 25: (25 * BLOCK + 1000, 4)}

    elif name in ("offset", "l5_offset"):
        # The offset part of the dumps with R_o not 0, so F_o grows between epochs:
        # corrections on a block whose first sample is a code epoch, an epoch in the
        # last 31 samples of a block and one on its last sample, each closed in the
        # next turn after a correction, and a START on an epoch sample of the old run.
        case.blocks = 16
        case.sample_cycles = 6
        lane = 0 if case.band == 0 else 2
        case.lanes = [lane]
        first_ch = case.lane_channels(lane)[0]
        g_nom = (1023 << 40) // 2047 + 3
        plan = [(44 * BLOCK, 44), (45 * BLOCK + 1023, 46), (46 * BLOCK, None),
                (44 * BLOCK + 1000, 45)]
        for number, (epoch, due) in enumerate(plan):
            ch = first_ch + number
            case.add_target(ch, code_len=1023, g_nom=g_nom)
            rate_o = rng.getrandbits(52) - (1 << 51)
            state = base_state(rng, {"Ro": rate_o & M64, "Gdll": rng.randint(-3000, 3000) & M32})
            place_epoch(case, ch, state, 41, epoch, 12)
            case.start(ch, 40, 41, 1, 10 + number, state)
            # the epoch must be there, except the one the START drops
            case.expect_dumps.append((ch, epoch, due is not None))
            if due is not None:
                case.correction(ch, due - 1, 1, 10 + number, due, rng.getrandbits(50) - (1 << 49),
                                rng.getrandbits(40) - (1 << 39), rng.randint(-90000, 90000))
            else:
                restart = base_state(rng, {"Ro": (rng.getrandbits(52) - (1 << 51)) & M64,
                                           "Gdll": rng.randint(-3000, 3000) & M32})
                case.start(ch, 45, 46, 2, 30 + number, restart)

    elif name in ("late_replaced", "l5_late_replaced"):
        # A correction due at b = 45 written after the lookup of b, on three channels:
        # never replaced, replaced before the lookup of b + 2, and replaced after it.
        # Each channel has an applied entry of that parity (due 43) still in the table
        # at the lookup of b, and an on-time entry of the other parity between them.
        case.blocks = 16
        case.sample_cycles = 6
        lane = 0 if case.band == 0 else 2
        case.lanes = [lane]
        due = 45
        replacements = (None, due + 2, due + 3)
        case.expect_applied = []
        for number, visible in enumerate(replacements):
            ch = case.lane_channels(lane)[number]
            run = 20 + number
            case.add_target(ch, code_len=1023, g_nom=(1023 << 40) // 2300)
            case.start(ch, 40, 41, 1, run, base_state(rng, {"Ro": rng.getrandbits(40) - (1 << 39)}))
            case.correction(ch, due - 3, 1, run, due - 2, rng.getrandbits(44) - (1 << 43),
                            rng.getrandbits(30) - (1 << 29), rng.randint(-20000, 20000))
            case.correction(ch, due + 1, 2, run, due, rng.getrandbits(44) - (1 << 43),
                            rng.getrandbits(30) - (1 << 29), rng.randint(-20000, 20000))
            case.correction(ch, due, 3, run, due + 1, rng.getrandbits(44) - (1 << 43),
                            rng.getrandbits(30) - (1 << 29), rng.randint(-20000, 20000))
            expected = [(ch, due - 2, 1), (ch, due + 1, 3)]
            if visible is None:
                expected.append((ch, due + 2, 2))
            else:
                case.correction(ch, visible, 4, run, due + 2, rng.getrandbits(44) - (1 << 43),
                                rng.getrandbits(30) - (1 << 29), rng.randint(-20000, 20000))
                if visible <= due + 2:
                    expected.append((ch, due + 2, 4))
                else:
                    expected += [(ch, due + 2, 2), (ch, due + 4, 4)]
            case.expect_applied += sorted(expected, key=lambda entry: entry[1])

    elif name.startswith("random") or name.startswith("l5_random"):
        random_lane(case, rng)

    else:
        raise SystemExit("unknown case %s" % name)
    return case


SCENARIOS = ["basic", "epoch_edges", "doppler_zero", "seg_code_meas", "corr_k2", "stale_corr",
             "due_wrap", "cmd_due_wrap", "late", "overrun", "l5_overrun", "budget", "time_break", "l5_basic", "l5_budget", "random_1",
             "random_2", "random_3", "l5_random_4", "l5_random_5", "offset", "l5_offset",
             "late_replaced", "l5_late_replaced"]


def build(name, seed):
    case = scenario(name, seed)
    # a measurement epoch every other block checks the full NCO state bit for bit
    for k in range(case.first_block + 1, case.first_block + case.blocks - 2, 2):
        if case.break_after is not None:
            break
        if k not in case.epochs and k - 1 not in case.epochs and k + 1 not in case.epochs:
            case.epochs[k] = (k * BLOCK + case.rng.randint(0, BLOCK - 1), 100 + k)
    case.run_model()
    for ch, index, sent in case.expect_dumps:
        chan = [c for l in case.lane_models.values() for c in l.channels if c.ch == ch][0]
        if (index in [i for i, _ in chan.dumps]) != sent:
            raise SystemExit("%s: channel %d %s a dump at %d" % (name, ch, "lacks" if sent else "has",
                                                                 index))
    if case.expect_applied is not None:
        got = sorted(case.applied, key=lambda entry: (entry[0], entry[1]))
        if got != sorted(case.expect_applied):
            raise SystemExit("%s: corrections applied %s, expected %s" % (name, got,
                                                                          sorted(case.expect_applied)))
    return case


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("name", help="a scenario, or all to write every one into a folder")
    parser.add_argument("out", help="case file, or the folder for all")
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args()
    names = SCENARIOS if args.name == "all" else [args.name]
    for name in names:
        path = "%s/corr_%s.case" % (args.out, name) if args.name == "all" else args.out
        case = build(name, args.seed)
        case.write(path)
        ndumps = sum(len(c.dumps) for l in case.lane_models.values() for c in l.channels)
        nsnaps = sum(len(c.snaps) for l in case.lane_models.values() for c in l.channels)
        print("%s: %d dumps, %d snapshots" % (name, ndumps, nsnaps))
    return 0


if __name__ == "__main__":
    sys.exit(main())
