#!/usr/bin/env python3
"""Directed blanker cases in the vector format of mit-vectors --stage blank, expected values from the model."""

import os
import sys

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))

from cpg_model.mitigation import BandConfig, Blanker, Entry  # noqa: E402

DELAY = 15


def count(code_i=0, code_q=0, present=True, idle=0, restart=False, config=None):
    """One count. A configuration (en, pre, post, threshold, max_run, release) puts itself in force."""
    return dict(code_i=code_i, code_q=code_q, present=present, idle=idle, restart=restart, config=config)


def quiet(number, idle=0):
    return [count(idle=idle) for _ in range(number)]


def pulses(number, code_i=7, code_q=7):
    return [count(code_i, code_q) for _ in range(number)]


def tone():
    # codes 3 and 3 are levels 7 and 7, 98 in all, and 3 and -4 are 7 and -7
    counts = [count(3, 3, config=(1, 0, 0, 99, 1024, 256))] + [count(3, 3) for _ in range(30)]
    counts += [count(3, -4, config=(1, 0, 0, 98, 20, 3))] + [count(3, -4, idle=n % 3) for n in range(60)]
    counts += quiet(5) + [count(3, 3) for _ in range(10)]
    return counts


def pre_post():
    # the second window of PRE 5 reaches the closing sample of the first
    counts = [count(config=(1, 5, 3, 200, 1024, 4))] + quiet(20)
    counts += [count(7, 7), count(-8, 0), count(1, 1)] + quiet(10)
    counts += pulses(1) + quiet(6) + [count(0, 7)] + quiet(3)
    # PRE 15 reaches the entry that the opening count pushes out
    counts += [count(config=(1, 15, 0, 200, 1024, 4))] + quiet(20) + pulses(1) + quiet(3)
    return counts


def run_release():
    counts = [count(config=(1, 3, 2, 200, 4, 3))] + quiet(16)
    counts += pulses(8) + quiet(1) + pulses(1) + quiet(5) + pulses(1) + quiet(6)
    # MAX_RUN 0 and RELEASE 0, so the window after a hold reaches the forced close
    counts += [count(config=(1, 15, 0, 200, 0, 0))] + quiet(16)
    counts += pulses(4) + quiet(1) + pulses(2) + quiet(4)
    counts += [count(config=(1, 15, 0, 200, 1, 2))] + quiet(16)
    counts += pulses(4) + quiet(2) + pulses(1) + quiet(4)
    return counts


def restart():
    counts = [count(config=(1, 6, 8, 200, 1024, 4))] + quiet(16)
    counts += pulses(1) + quiet(3) + [count(restart=True)] + quiet(2) + pulses(1) + quiet(12)
    # a restart on a pulse sample opens a window that reaches nothing before it
    counts += [count(6, 6), count(7, 7, restart=True)] + quiet(12)
    counts += [count(present=False, restart=True), count(0, 1), count(7, -8)]
    return counts


def missing():
    counts = [count(config=(1, 8, 3, 200, 6, 3))] + quiet(16)
    counts += [count(present=False), count(5, 5), count(present=False), count(present=False), count(7, 7)]
    counts += [count(present=False, idle=7), count(), count(present=False), count()] + quiet(2)
    counts += pulses(1) + [count(7, 7, present=(n % 2 == 0)) for n in range(14)]
    counts += [count(present=False) for _ in range(5)] + quiet(3) + pulses(1)
    # disabled, then enabled on a count that is itself a pulse
    counts += [count(config=(0, 8, 3, 2, 6, 3))] + pulses(20)
    counts += [count(7, 7, config=(1, 15, 3, 2, 6, 3))] + pulses(20)
    return counts


CASES = {"tone": tone, "pre_post": pre_post, "run_release": run_release, "restart": restart,
         "missing": missing}


def band_config(values):
    config = BandConfig()
    config.blank_en = bool(values[0])
    config.pre, config.post, config.threshold, config.max_run, config.release = values[1:]
    return config


def write_case(name, path):
    counts = CASES[name]() + quiet(DELAY + 5)
    blanker = Blanker()
    config = None
    with open(path, "w") as handle:
        handle.write("# blanker case %s\n" % name)
        for index, entry_count in enumerate(counts):
            switch = entry_count["config"] is not None
            if switch:
                handle.write("C %d %d %d %d %d %d\n" % entry_count["config"])
                config = band_config(entry_count["config"])
            entry = Entry(blanker.seq, index, entry_count["present"], entry_count["code_i"],
                          entry_count["code_q"], entry_count["restart"], False, None)
            blanker.seq += 1
            pulse, overload, leaving = blanker.enter(entry, config, entry_count["restart"] or switch)
            if leaving is None:
                expected = "0 0 0 0 0 0"
            else:
                expected = "1 %d %d %d %d %d" % (int(leaving.present), leaving.code_i, leaving.code_q,
                                                 int(leaving.present and leaving.blanked), int(leaving.overload))
            handle.write("S %d %d %d %d %d %d | %s %d %d\n" % (
                entry_count["idle"], int(entry.present), entry.code_i, entry.code_q, int(entry.restart),
                int(switch), expected, int(pulse), int(overload)))
    return 0


def main(argv):
    if len(argv) != 2 or argv[0] not in CASES:
        print("usage: blank_case.py {%s} FILE" % "|".join(CASES), file=sys.stderr)
        return 2
    return write_case(argv[0], argv[1])


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
