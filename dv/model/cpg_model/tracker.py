"""Block-by-block tracking of channels with the loop closed, as the lanes run them."""
import numpy as np

from .defs import DEFS
from .lane import ACC_W, NUM_TAPS, Dump, flag, wrap_signed
from .nco import BLOCK, COS_TABLE, REPLICA_ONE, SIN_TABLE, Channel


STATE_IDLE, STATE_HANDOVER, STATE_PULL_IN, STATE_PLL_LOCK, STATE_TRACKING, STATE_LOST = range(6)
REASON_COMMAND, REASON_LOCK, REASON_UNLOCK, REASON_LOST = 1, 2, 3, 4
STATE_MODES = {STATE_PULL_IN: 1, STATE_PLL_LOCK: 2, STATE_TRACKING: 3}


def next_run(run, lane_run):
    """Run number of the next START or HANDOVER: one up, skipping 0 and the lane's last applied run."""
    following = (run + 1) & 0xFF
    while following in (0, lane_run):
        following = (following + 1) & 0xFF
    return following


def next_seq(seq, lane_seq):
    """Mailbox sequence number of the next entry: one up, or two where one gives the lane's last acted."""
    following = (seq + 1) & 0xFF
    if following == lane_seq:
        following = (following + 1) & 0xFF
    return following


class ChannelControl:
    """State of one channel in cpg_chan, judged on every loop status word.

    thresholds are FLL_COUNT, PLL_COUNT and UNLOCK_COUNT of LOCK_CONFIG.
    """

    def __init__(self, loop, state=STATE_TRACKING, thresholds=(4, 4, 8)):
        self.loop = loop
        self.state = state
        self.reason = REASON_COMMAND
        self.thresholds = [max(value, 1) for value in thresholds]
        self.count = 0
        self.changes = []
        self.losses = 0

    def judge(self, status):
        if self.state not in STATE_MODES:
            return
        if status.lost and not status.aided:
            self.change(STATE_LOST, REASON_LOST, status)
            self.losses += 1
            self.loop.active = False
            self.loop.clear_word()
            return
        if self.state == STATE_PULL_IN:
            met, threshold, following, reason = status.freq_lock, self.thresholds[0], STATE_PLL_LOCK, REASON_LOCK
        elif self.state == STATE_PLL_LOCK:
            met, threshold, following, reason = status.phase_lock, self.thresholds[1], STATE_TRACKING, REASON_LOCK
        else:
            met, threshold, following, reason = (not status.phase_lock, self.thresholds[2], STATE_PLL_LOCK,
                                                 REASON_UNLOCK)
        if not met:
            self.count = 0
            return
        self.count += 1
        if self.count >= threshold:
            self.change(following, reason, status)
            self.loop.mode = STATE_MODES[following]

    def change(self, state, reason, status):
        self.state = state
        self.reason = reason
        self.count = 0
        self.changes.append((status.block, state, reason))


class TrackedChannel:
    """One channel in a lane: NCOs, taps, dumps, snapshots and its loop."""

    def __init__(self, channel_id, target, schedule, spacing, loop=None, control=None):
        self.channel_id = channel_id
        self.control = control
        self.target = target
        self.schedule = schedule
        self.spacing = spacing
        self.loop = loop
        self.nco = Channel(target, schedule)
        self.nco.begin()
        self.nco.extend()
        self.start = BLOCK * schedule.start_block
        self.open = np.zeros((NUM_TAPS, 2), dtype=object)
        self.opened = self.start
        self.open_invalid = False
        self.first_dump = True
        self.dumps = []
        self.snapshots = []

    def process(self, block, samples_i, samples_q, valid=True, epochs=()):
        """Run block's 1024 tracking samples; epochs are (number, tracking index) in the block."""
        near, far = self.spacing
        first = BLOCK * block
        if first + BLOCK <= self.start:
            return
        while self.nco.next_block <= block + 1:
            self.nco.extend()
        lo = max(first, self.start)
        last = first + BLOCK
        carrier, replica, noise, epoch = self.nco.streams(lo - far, last + far)
        count = last - lo
        inner = slice(far, far + count)
        index = carrier[inner]
        samples_i = np.asarray(samples_i[lo - first:], dtype=np.int64)
        samples_q = np.asarray(samples_q[lo - first:], dtype=np.int64)
        wiped_i = samples_i * COS_TABLE[index] + samples_q * SIN_TABLE[index]
        wiped_q = samples_q * COS_TABLE[index] - samples_i * SIN_TABLE[index]
        taps = (replica[far + far:far + far + count], replica[far + near:far + near + count],
                replica[far:far + count], replica[far - near:far - near + count], replica[0:count],
                REPLICA_ONE * (1 - 2 * noise[inner]))
        products = np.empty((NUM_TAPS, 2, count), dtype=np.int64)
        for tap, values in enumerate(taps):
            products[tap, 0] = wiped_i * values
            products[tap, 1] = wiped_q * values

        # snapshots use the state before the block's dumps change anything
        for number, sample in epochs:
            if sample >= self.start:
                self.snapshot(number, sample, valid)

        position = 0
        for epoch_sample in (np.nonzero(epoch[inner])[0] + lo):
            epoch_sample = int(epoch_sample)
            if epoch_sample <= self.start:
                continue
            end = epoch_sample - lo
            if end > position and not valid:
                self.open_invalid = True
            self.open += products[:, :, position:end].sum(axis=2).astype(object)
            self.close(epoch_sample)
            position = end
            self.open_invalid = False
        if position < count and not valid:
            self.open_invalid = True
        self.open += products[:, :, position:].sum(axis=2).astype(object)
        self.nco.forget(first - 64)

    def close(self, epoch_sample):
        state, _ = self.nco.state_at(epoch_sample - 1)
        sign, sec_bit = self.target.sec_chip(state.sec_index)
        flags = 0
        if self.first_dump:
            flags |= flag("PARTIAL")
        if self.open_invalid:
            flags |= flag("INVALID")
        if sec_bit:
            flags |= flag("SEC_CHIP")
        if self.target.band:
            flags |= flag("BAND")
        if any(self.opened <= BLOCK * block < epoch_sample for block in self.nco.late_corrections):
            flags |= flag("LATE_CORR")
        if any(self.opened <= sample < epoch_sample for sample in self.nco.late_segments):
            flags |= flag("SEG_LATE")
        sums = [(int(wrap_signed(sign * int(self.open[tap, 0]), ACC_W)),
                 int(wrap_signed(sign * int(self.open[tap, 1]), ACC_W))) for tap in range(NUM_TAPS)]
        offset, _ = self.nco.state_at(epoch_sample)
        dump = Dump(channel=self.channel_id, run=self.schedule.run, period=state.period,
                    index=epoch_sample, sums=sums, flags=flags, freq_o=offset.freq_o, rate_o=offset.rate_o,
                    code_dll=offset.code_dll)
        dump.count = 2 * epoch_sample if self.target.band == 0 else epoch_sample

        self.dumps.append(dump)
        self.first_dump = False
        self.opened = epoch_sample
        self.open[:] = 0
        if self.loop is not None:
            integrations = len(self.loop.statuses)
            correction = self.loop.dump(dump)
            if correction is not None:
                self.nco.add_correction(correction)
            if self.control is not None and len(self.loop.statuses) > integrations:
                self.control.judge(self.loop.statuses[-1])

    def snapshot(self, number, sample, valid):
        flags = 1 << DEFS["SFLAG_VALID"]
        if not valid:
            flags |= 1 << DEFS["SFLAG_INVALID_BLOCK"]
        if sample >> 10 in self.nco.late_corrections:
            flags |= 1 << DEFS["SFLAG_LATE_CORR"]
        if sample >> 10 in {late >> 10 for late in self.nco.late_segments}:
            flags |= 1 << DEFS["SFLAG_SEG_LATE"]
        count = 2 * sample if self.target.band == 0 else sample
        snap = self.nco.snapshot(self.channel_id, number, count, flags)
        self.snapshots.append(snap)


def run_channels(channels, stream_of_band, first_block, last_block, epochs_of_band, invalid_of_band):
    """Run every channel over blocks first_block..last_block-1.

    stream_of_band(band, block) returns the block's tracking I and Q arrays.
    epochs_of_band[band] maps a block to its (number, tracking index) list.
    """
    for block in range(first_block, last_block):
        for band in (0, 1):
            members = [channel for channel in channels if channel.target.band == band]
            if not members:
                continue
            samples_i, samples_q = stream_of_band(band, block)
            valid = block not in invalid_of_band[band]
            epochs = epochs_of_band[band].get(block, ())
            for channel in members:
                channel.process(block, samples_i, samples_q, valid, epochs)
