"""Measurement records: expected contents and comparison with what the design wrote."""
from dataclasses import dataclass, field

HEADER_BYTES = 32
ENTRY_BYTES = 32


def little(data, offset, size):
    return int.from_bytes(bytes(data[offset:offset + size]), "little")


@dataclass
class Entry:
    channel: int
    period: int = 0
    chip: int = 0
    flags: int = 0
    code_frac: int = 0
    cycles: int = 0
    carrier_frac: int = 0
    freq: int = 0
    code_rate: int = 0
    cn0: int = 0
    lock: int = 0

    @classmethod
    def from_snapshot(cls, snap):
        return cls(channel=snap.channel, period=snap.period, chip=snap.chip, flags=snap.flags & 15,
                   code_frac=snap.code_frac, cycles=snap.cycles, carrier_frac=snap.carrier_frac,
                   freq=snap.freq, code_rate=snap.code_rate)

    @classmethod
    def parse(cls, data):
        return cls(channel=data[30], period=little(data, 0, 4), chip=little(data, 4, 2),
                   flags=little(data, 6, 2), code_frac=little(data, 8, 4), cycles=little(data, 12, 4),
                   carrier_frac=little(data, 16, 4), freq=little(data, 20, 4),
                   code_rate=little(data, 24, 4), cn0=little(data, 28, 2), lock=data[31])

    def phase_spans(self):
        return ((0, 4), (4, 2), (6, 2), (8, 4), (12, 4), (16, 4), (20, 4), (24, 4))

    def phase_fields(self):
        return (self.period, self.chip, self.flags, self.code_frac, self.cycles, self.carrier_frac,
                self.freq, self.code_rate)


PHASE_NAMES = ("period", "chip", "flags", "code_frac", "cycles", "carrier_frac", "freq", "code_rate")


@dataclass
class Record:
    epoch: int
    flags: int
    entries_count: int
    count: int
    seconds: int
    subsecond: int
    dropped: int
    entries: list = field(default_factory=list)

    @classmethod
    def parse(cls, data, channels):
        record = cls(epoch=little(data, 0, 4), flags=little(data, 4, 2), entries_count=data[6],
                     count=little(data, 8, 8), seconds=little(data, 16, 4),
                     subsecond=little(data, 20, 8), dropped=little(data, 28, 4))
        for channel in range(channels):
            offset = HEADER_BYTES + ENTRY_BYTES * channel
            record.entries.append(Entry.parse(data[offset:offset + ENTRY_BYTES]))
        return record


# header flag bits of the mitigation flags: L1 in bits 9:6, L5 in bits 13:10
MIT_SHIFT = 6
MIT_BANDS = (("L1", 11, 0), ("L5", 10, 4))


def chain_summaries(run, block_log2):
    """Block number -> summary, from the output of the mitigation chain model (run_chain)."""
    return {int(count) >> block_log2: int(summary)
            for count, summary in zip(run["count"], run["summary"]) if summary >= 0}


def epoch_mitigation(epoch_counts, summaries, first_count):
    """Mitigation flags of each reported epoch, as the time base gathers them.

    epoch_counts holds N_e of the epochs reported since the trackers started (or since a time break), in
    order, and first_count the first count after that start. summaries maps "L1" and "L5" to
    {block: summary}. Each epoch gets the OR of the summaries of the blocks after the previous epoch's
    block up to its own, and the first one from the block of first_count on.
    """
    previous = {band: (first_count >> log2) - 1 for band, log2, _ in MIT_BANDS}
    flags = []
    for count in epoch_counts:
        value = 0
        for band, log2, shift in MIT_BANDS:
            block = count >> log2
            table = summaries.get(band, {})
            for number in range(previous[band] + 1, block + 1):
                value |= table.get(number, 0) << shift
            previous[band] = max(previous[band], block)
        flags.append(value)
    return flags


def lock_byte(status_word):
    return (status_word >> 16) & 0xFF


def read_records(path, channels):
    """Records as the testbench saved them: one line of 16-byte beats per record, beat 0 first."""
    records = []
    beats = 2 + 2 * channels
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words:
                continue
            data = bytearray()
            unknown = set()
            for number, word in enumerate(words[:beats]):
                for digit, character in enumerate(word.lower()):
                    if character in "xz":
                        unknown.add(16 * number + 15 - digit // 2)
                data += int(word.lower().replace("x", "0").replace("z", "0"), 16).to_bytes(16, "little")
            record = Record.parse(data, channels)
            record.unknown = unknown
            records.append(record)
    return records


@dataclass
class Expected:
    """What a record of one epoch must hold."""

    epoch: int
    count: int
    entries: dict = field(default_factory=dict)
    status_choices: dict = field(default_factory=dict)


def compare(records, expected, channels, check_time=None):
    """Returns a list of short cases: (epoch, field, expected, seen)."""
    cases = []
    by_epoch = {item.epoch: item for item in expected}
    seen_epochs = set()
    for record in records:
        item = by_epoch.get(record.epoch)
        if item is None:
            cases.append((record.epoch, "record", "no such epoch", f"count {record.count}"))
            continue
        if record.epoch in seen_epochs:
            cases.append((record.epoch, "record", "written once", "written twice"))
        seen_epochs.add(record.epoch)
        if record.count != item.count:
            cases.append((record.epoch, "count", item.count, record.count))
        if record.entries_count != channels:
            cases.append((record.epoch, "entry count", channels, record.entries_count))
        if check_time is not None:
            cases += check_time(record, item)
        for channel in range(channels):
            entry = record.entries[channel]
            if entry.channel != channel:
                cases.append((record.epoch, f"channel {channel} number", channel, entry.channel))
            wanted = item.entries.get(channel)
            if wanted is None:
                if entry.phase_fields() != (0,) * 8 or entry.cn0 or entry.lock:
                    cases.append((record.epoch, f"channel {channel}", "empty entry", "fields set"))
                continue
            base = HEADER_BYTES + ENTRY_BYTES * channel
            unknown = getattr(record, "unknown", set())
            for name, mine, theirs, (start, size) in zip(PHASE_NAMES, wanted.phase_fields(),
                                                         entry.phase_fields(), entry.phase_spans()):
                if any(base + start + offset in unknown for offset in range(size)):
                    cases.append((record.epoch, f"channel {channel} {name}", hex(mine), "X"))
                elif mine != theirs:
                    cases.append((record.epoch, f"channel {channel} {name}", hex(mine), hex(theirs)))
            choices = item.status_choices.get(channel, [0])
            if not any(entry.cn0 == (word & 0xFFFF) and entry.lock == lock_byte(word) for word in choices):
                cases.append((record.epoch, f"channel {channel} cn0/lock",
                              " or ".join(f"{word & 0xFFFF}/{lock_byte(word):02x}" for word in choices),
                              f"{entry.cn0}/{entry.lock:02x}"))
    return cases


def pack_record(record, channels):
    """Record bytes as the design writes them, for self-checks."""
    data = bytearray(HEADER_BYTES + ENTRY_BYTES * channels)
    data[0:4] = record.epoch.to_bytes(4, "little")
    data[4:6] = record.flags.to_bytes(2, "little")
    data[6] = channels
    data[8:16] = record.count.to_bytes(8, "little")
    data[16:20] = record.seconds.to_bytes(4, "little")
    data[20:28] = record.subsecond.to_bytes(8, "little")
    data[28:32] = record.dropped.to_bytes(4, "little")
    for channel in range(channels):
        entry = record.entries[channel] if channel < len(record.entries) else Entry(channel=channel)
        offset = HEADER_BYTES + ENTRY_BYTES * channel
        fields = ((0, 4, entry.period), (4, 2, entry.chip), (6, 2, entry.flags), (8, 4, entry.code_frac),
                  (12, 4, entry.cycles), (16, 4, entry.carrier_frac), (20, 4, entry.freq),
                  (24, 4, entry.code_rate), (28, 2, entry.cn0))
        for start, size, value in fields:
            data[offset + start:offset + start + size] = value.to_bytes(size, "little")
        data[offset + 30] = channel
        data[offset + 31] = entry.lock
    return data


def write_records(path, records, channels):
    with open(path, "w") as handle:
        for record in records:
            data = pack_record(record, channels)
            beats = [int.from_bytes(data[16 * k:16 * k + 16], "little") for k in range(len(data) // 16)]
            handle.write(" ".join(format(beat, "032x") for beat in beats) + "\n")
