"""Top-level run of many STARTs on one channel: register scripts with the expected run and sequence numbers."""
import argparse
import os
import sys

from .nco import BAND_L1
from .scenario import Scenario, ScenarioSpec
from .topcase import (MODE_PLL, Script, loop_commands, loop_config, pn_seed, prediction_ring, staging_words,
                      time_set_commands)

CHANNEL_BASE = 0x4000
CORR_BASE = 0x7000
STATE_TRACKING = 4
REASON_COMMAND = 1
ENABLE_BIT = 1 << 24
RUNNING_BIT = 1 << 25


def next_number(value, skipped):
    """The next run or sequence number, one up modulo 2^8 and past every value in skipped."""
    value = (value + 1) & 0xFF
    while value in skipped:
        value = (value + 1) & 0xFF
    return value


class Numbers:
    """A channel's run and sequence numbers as cpg_chan gives them.

    Every entry written moves SEQ on, past the SEQ the lane last acted on for
    the channel. Every START moves the run on, past 0 and past the run of the
    lane's last applied START. The lane's values are 0 after rst_n.
    """

    def __init__(self):
        self.run = 0
        self.seq = 0
        self.lane_run = 0
        self.lane_seq = 0

    def start(self):
        self.seq = next_number(self.seq, {self.lane_seq})
        self.run = next_number(self.run, {0, self.lane_run})

    def applied(self):
        self.lane_run = self.run
        self.lane_seq = self.seq


def chan_status(numbers, running=False):
    """STATUS of a channel started in TRACKING by command."""
    return (STATE_TRACKING | (REASON_COMMAND << 4) | (numbers.run << 8) | (numbers.seq << 16) | ENABLE_BIT
            | (RUNNING_BIT if running else 0))


def write_scripts(folder, start_block, early_starts, ahead):
    """prime.txt sets the time and the channel's loop, staging words and mode.
    wrap.txt is run when BLOCK_L1 reads start_block - 3: early_starts STARTs
    for the block ahead blocks on, written back to back with nothing between,
    then the START for start_block, whose run the records follow."""
    spec = ScenarioSpec.load(os.path.join(folder, "scenario.json"))
    scenario = Scenario(spec)
    index = 0
    item = spec.satellites[index]
    if item.band != BAND_L1:
        raise SystemExit("the run needs an L1 channel")
    channel = item.channel
    base = CHANNEL_BASE + 128 * channel
    far_block = start_block - 3 + ahead

    prime = Script()
    time_set_commands(prime, start_block)
    target, schedule = scenario.start_schedule(index, start_block, 1, pn_seed(channel))
    segments = scenario.segments(index, start_block)
    if segments:
        prediction_ring(prime, channel, segments)
    prime.comment(f"channel {channel}")
    loop_commands(prime, 0x6000 + 64 * channel, loop_config(item.band, spec, item), False)
    for number, word in enumerate(staging_words(schedule.state)):
        prime.write(base + 0x10 + 4 * number, word)
    prime.write(base + 0x08, MODE_PLL)
    prime.check(base + 0x0C, 0, 0xFFFF00)
    prime.check(CORR_BASE + 32 * channel + 0x04, 0)
    prime.save(os.path.join(folder, "prime.txt"))

    numbers = Numbers()
    wrap = Script()
    wrap.comment(f"{early_starts} STARTs for block {far_block}")
    wrap.write(base + 0x04, far_block)
    for _ in range(early_starts):
        wrap.write(base + 0x00, 1)
        numbers.start()
    if early_starts:
        wrap.check(base + 0x60, 0x5, 0xFF)
        wrap.check(base + 0x0C, chan_status(numbers), 0x03FFFF77)
        wrap.check(CORR_BASE + 32 * channel + 0x04, 0)

    wrap.comment(f"START for block {start_block}")
    wrap.write(base + 0x04, start_block)
    wrap.write(base + 0x00, 1)
    numbers.start()
    if numbers.run != schedule.run:
        raise SystemExit(f"run {numbers.run} of the last START, the records are modelled for run {schedule.run}")
    wrap.check(base + 0x60, 0x5, 0xFF)
    wrap.check(base + 0x0C, chan_status(numbers), 0x03FFFF77)

    # running from its block, with the entry's run and SEQ
    numbers.applied()
    wrap.poll(CORR_BASE + 32 * channel + 0x04, 0x1 | (numbers.run << 8) | (numbers.seq << 16), 0xFFFF03, 6 * 18018)
    wrap.check(base + 0x0C, chan_status(numbers, running=True), 0x03FFFF77)
    wrap.check(base + 0x64, start_block)
    wrap.save(os.path.join(folder, "wrap.txt"))
    print(f"channel {channel}: {early_starts} STARTs for block {far_block}, then one for block {start_block}, "
          f"run {numbers.run} sequence {numbers.seq}")
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cpg_model.topseq")
    commands = parser.add_subparsers(dest="command", required=True)

    write = commands.add_parser("write", help="write prime.txt and wrap.txt for the scenario in a folder")
    write.add_argument("--dir", required=True)
    write.add_argument("--block", type=int, required=True, help="L1 block of the last START")
    write.add_argument("--starts", type=int, default=255, help="STARTs for the far block before it")
    write.add_argument("--ahead", type=int, default=1000,
                       help="blocks from BLOCK_L1 at the first START to the far block")

    arguments = parser.parse_args(argv)
    if arguments.command == "write":
        return write_scripts(arguments.dir, arguments.block, arguments.starts, arguments.ahead)
    return 2


if __name__ == "__main__":
    sys.exit(main())
