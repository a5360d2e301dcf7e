"""Receiver time, PPS seconds and event tags, checked against a top-level run log."""

NOMINAL = 40920000
ONE = 1 << 32
SECOND = NOMINAL * ONE
# The PPS residual may differ from the model by 2^-16 sample at most
RESIDUAL_TOLERANCE = 1 << 16
# The look-ahead finds a second when it is 4,080 counts ahead of the live count,
# and hands it over then if PPS_EN is set. A PPS_EN write logged less than
# HANDOVER_SPREAD counts after that point may fall on either side of the
# handover, because the live count lags the band port and the write takes a
# few cycles.
LOOKAHEAD = 4080
HANDOVER_SPREAD = 64
# PPS_EN set again this close to the pulse's count may or may not bring it
ENABLE_MARGIN = 64


def signed32(value):
    value &= 0xFFFFFFFF
    return value - (1 << 32) if value >> 31 else value


def fields(value):
    """Seconds, whole samples below 40,920,000 and fraction, as the registers show T."""
    seconds, sub = divmod(value, SECOND)
    return seconds, sub // ONE, sub % ONE


def change_value(seconds, samples, frac):
    """CHANGE_SEC (two's complement), CHANGE_SAMPLES and CHANGE_FRAC as one value in 2^-32 sample."""
    return signed32(seconds) * SECOND + samples * ONE + frac


class Era:
    """One count timeline, from power-on or an fe reset to the next fe reset."""

    def __init__(self, number):
        self.number = number
        self.changes = {}
        self.core_resets = []
        self.pps_enable = [(0, False)]
        self.width = [(0, 4092000)]
        self.events = []
        self.tags = []
        self.snapshots = []
        self.late = []
        self.pins = []
        self.reports = []
        self.registers = []
        self.end = 0
        self.times = {}
        self.all_times = {}
        self.pulses = []

    def setting(self, table, count):
        value = table[0][1]
        for start, item in table:
            if start <= count:
                value = item
        return value

    def handed_over(self, count):
        """True when the pulse at count must fire and be reported, False when it must not, None when open.

        The pulse is handed to the fe side when the look-ahead finds it, if
        PPS_EN is set then. A pulse found while PPS_EN is clear is still the
        next second that T reaches, so setting PPS_EN again before its count
        brings it.
        """
        handover = count - LOOKAHEAD
        changes = self.pps_enable[1:]
        if any(handover <= start < handover + HANDOVER_SPREAD for start, _ in changes):
            return None
        if self.setting(self.pps_enable, handover - 1):
            return True
        for start, enabled in changes:
            if start < handover + HANDOVER_SPREAD or not enabled:
                continue
            if start < count - ENABLE_MARGIN:
                return True
            if start <= count + ENABLE_MARGIN:
                return None
            break
        return False

    def time_at(self, count):
        return self.all_times.get(count, 0)

    def run(self, wanted):
        """Step time count by count, following the change rules, from the first set to the era's end."""
        if not self.changes:
            return
        first = min(self.changes)
        resets = sorted(self.core_resets)
        reported = {report[1] for report in self.reports}
        t = 0
        rate = ONE
        valid = False
        base = None
        for count in range(first, self.end + 1):
            while resets and resets[0] <= count:
                resets.pop(0)
                valid = False
                base = None
                rate = ONE
            change = self.changes.get(count)
            if change and (change[0] == "set" or valid):
                kind, value, new_rate = change
                rate = ONE + new_rate
                if kind == "set":
                    t = value
                    valid = True
                    base = t // SECOND
                else:
                    t = t + rate + value
            elif valid:
                t += rate
            if not valid:
                continue
            if count in wanted:
                self.times[count] = t
            if count in reported:
                self.all_times[count] = t
            second = t // SECOND
            if second > base:
                self.pulses.append((count, second, t - second * SECOND, second - base - 1))
                base = second


def read_log(path):
    eras = [Era(0)]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            era = eras[-1]
            kind, values = words[0], words[1:]
            try:
                if kind == "era":
                    if era.changes or era.events or era.pins or era.reports or era.tags or era.registers:
                        # PPS_EN and PPS_WIDTH are core registers and outlive an fe reset
                        eras.append(Era(len(eras)))
                        eras[-1].pps_enable = [(0, era.pps_enable[-1][1])]
                        eras[-1].width = [(0, era.width[-1][1])]
                elif kind in ("set", "steer"):
                    count, seconds, samples, frac, rate = (int(value) for value in values)
                    era.changes[count] = (kind, change_value(seconds, samples, frac), signed32(rate))
                elif kind == "core_reset":
                    # a core reset drops the change still pending
                    reset = int(values[0])
                    era.core_resets.append(reset)
                    era.changes = {count: item for count, item in era.changes.items() if count < reset}
                elif kind == "pps_en":
                    era.pps_enable.append((int(values[1]), values[0] == "1"))
                elif kind == "width":
                    era.width.append((int(values[1]), int(values[0])))
                elif kind == "pin":
                    era.pins.append((int(values[0]), int(values[1])))
                elif kind == "pps_regs":
                    era.registers.append(tuple(int(value) for value in values[:3]))
                elif kind == "report":
                    era.reports.append(tuple(int(value) for value in values[:6]))
                elif kind == "event":
                    era.events.append((int(values[0]), values[1]))
                elif kind == "late":
                    era.late.append((int(values[0]), int(values[1])))
                elif kind == "time":
                    era.snapshots.append(tuple(int(value) for value in values[:4]))
                elif kind == "tag":
                    era.tags.append(tuple(int(value) for value in values[:5]))
                elif kind == "end":
                    era.end = int(values[0])
                else:
                    raise ValueError(kind)
            except (ValueError, IndexError):
                raise SystemExit(f"{path}:{number}: cannot read '{line.strip()}'")
    return eras


def check_era(era, margin):
    cases = []
    # an era cut by an fe reset ends at the last count it mentions
    seen = [count for count, _ in era.events] + [tag[0] for tag in era.tags] + [pin[0] for pin in era.pins]
    seen += [report[1] for report in era.reports] + list(era.changes) + era.core_resets
    seen += [snapshot[0] for snapshot in era.snapshots]
    seen += [at for _, _, at in era.registers]
    era.end = max([era.end] + seen)
    wanted = {count for count, mode in era.events if mode == "expect"}
    era.run(wanted | {snapshot[0] for snapshot in era.snapshots})
    prefix = f"era {era.number}"

    # Which pulses fire: where PPS_EN changed near a handover, what the run shows decides
    due = [pulse for pulse in era.pulses if pulse[0] + margin <= era.end]
    pin_counts = {pin[0] for pin in era.pins}
    report_counts = {report[1] for report in era.reports}
    fired = {}
    for count, second, residual, skipped in due:
        fired[count] = era.handed_over(count)
        if fired[count] is None:
            fired[count] = count in pin_counts or count in report_counts
            print(f"time-check: {prefix} second {second}: PPS_EN changed near its handover, "
                  f"{'fired' if fired[count] else 'not fired'}")

    # PPS pin: one rise per pulse handed over, at its count, for the programmed width
    pins = list(era.pins)
    previous_end = -1
    for count, second, residual, skipped in due:
        enabled = fired[count]
        width = era.setting(era.width, count)
        if not enabled or width == 0 or count < previous_end:
            if pins and pins[0][0] == count:
                cases.append(f"{prefix} second {second}: pin rose at count {count} with the output off or high")
                pins.pop(0)
            continue
        if not pins:
            cases.append(f"{prefix} second {second}: pin expected at count {count}, no rise seen")
            continue
        seen, high = pins.pop(0)
        late = any(first <= count <= last for first, last in era.late)
        if late and seen <= count:
            cases.append(f"{prefix} second {second}: late pin expected after count {count}, rose at {seen}")
        elif not late and seen != count:
            cases.append(f"{prefix} second {second}: pin expected at count {count}, rose at {seen}")
        elif high >= 0 and high != width:
            cases.append(f"{prefix} second {second}: pin high for {high} fe_clk cycles, expected {width}")
        previous_end = count + width
    for seen, _ in pins:
        if seen + margin <= era.end:
            cases.append(f"{prefix}: pin rose at count {seen}, no second due there")

    # PPS registers: one report per pulse, in order
    reports = list(era.reports)
    for count, second, residual, skipped in due:
        if not fired[count]:
            if reports and reports[0][1] == count:
                cases.append(f"{prefix} second {second}: reported at count {count}, "
                             f"although PPS_EN was clear at its handover")
                reports.pop(0)
            continue
        if not reports:
            cases.append(f"{prefix} second {second} at count {count}: no report read")
            continue
        seen = reports.pop(0)
        seen_second, seen_count, samples, frac, seen_skipped, flags = seen
        seen_residual = samples * ONE + frac
        late = int(any(first <= count <= last for first, last in era.late))
        if (seen_second, seen_count, seen_skipped, flags & 1) != (second, count, skipped, late):
            cases.append(f"{prefix}: report second {seen_second} count {seen_count} skipped {seen_skipped} "
                         f"late {flags & 1}, expected second {second} count {count} skipped {skipped} late {late}")
        if abs(seen_residual - residual) > RESIDUAL_TOLERANCE:
            # T at the reported count minus the design's own T(N) - K shows a time offset as one number
            offset = era.time_at(seen_count) - seen_second * SECOND - seen_residual if seen_count >= 0 else None
            cases.append(f"{prefix} second {second}: residual {seen_residual / ONE:.10f} samples, "
                         f"expected {residual / ONE:.10f}"
                         + (f" (the design's T at its count is {offset / ONE:.10f} samples behind the model)"
                            if offset is not None else ""))
    for seen in reports:
        cases.append(f"{prefix}: report of second {seen[0]} at count {seen[1]} with no pulse due")

    # PPS_SEC and PPS_COUNT read at a count: the last pulse fired well before it
    for second, count, at in era.registers:
        last = [pulse for pulse in due if fired[pulse[0]] and pulse[0] + 300 <= at]
        if last and (second, count) != (last[-1][1], last[-1][0]):
            cases.append(f"{prefix}: PPS_SEC {second} PPS_COUNT {count} read at count {at}, "
                         f"expected second {last[-1][1]} at count {last[-1][0]}")

    # Live time read from TIME_* at the snapshot count
    for count, seconds, samples, frac in era.snapshots:
        truth = era.times.get(count)
        if truth is not None and (seconds, samples, frac) != fields(truth):
            cases.append(f"{prefix}: TIME_* at count {count} {seconds} s + {samples}.{frac:08x}, "
                         f"expected {truth // SECOND} s + {(truth % SECOND) // ONE}.{truth % ONE:08x}")

    # Event tags: every expected event once, in order, with T at its count
    expected = [count for count, mode in era.events if mode == "expect"]
    tags = list(era.tags)
    for position, count in enumerate(expected):
        if position >= len(tags):
            cases.append(f"{prefix}: event at count {count} has no tag")
            continue
        tag_count, seconds, samples, frac, flags = tags[position]
        if tag_count != count:
            cases.append(f"{prefix}: tag {position} at count {tag_count}, event at {count}")
            continue
        truth = era.times.get(count)
        if (flags & 1) != (truth is not None):
            cases.append(f"{prefix}: tag at count {count} time-valid flag {flags & 1}, "
                         f"expected {int(truth is not None)}")
        elif truth is not None and (seconds, samples, frac) != fields(truth):
            cases.append(f"{prefix}: tag at count {count} time {seconds} s + {samples}.{frac:08x}, "
                         f"expected {truth // SECOND} s + {(truth % SECOND) // ONE}.{truth % ONE:08x}")
    for tag in tags[len(expected):]:
        cases.append(f"{prefix}: extra tag at count {tag[0]}")
    return cases, len(due)


def check_log(path, margin=2000):
    """Print every difference between the run log and the model; 0 when there is none."""
    eras = read_log(path)
    cases = []
    pulses = events = 0
    for era in eras:
        found, due = check_era(era, margin)
        cases += found
        pulses += due
        events += len(era.tags)
    snapshots = sum(len(era.snapshots) for era in eras)
    print(f"time-check: {len(eras)} count timelines, {pulses} seconds due, {events} tags, "
          f"{snapshots} time snapshots, {len(cases)} differences")
    for case in cases[:40]:
        print(f"  {case}")
    for era in eras:
        for count, second, residual, skipped in era.pulses:
            print(f"  model: era {era.number} second {second} at count {count}, residual "
                  f"{residual / ONE:.6f} samples, {skipped} skipped")
    if not any(era.changes for era in eras):
        print("time-check: the log holds no time change, so nothing was checked")
        return 1
    return 1 if cases else 0
