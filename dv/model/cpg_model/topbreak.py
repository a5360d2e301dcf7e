"""Top-level searches ended by an fe reset: band files, register scripts and the record check."""
import argparse
import json
import os
import sys

import numpy as np

from .acq import MILLISECOND, Search, SearchResult, record_words
from .acqcase import make_case
from .nco import BAND_L1, BLOCK
from .topacq import (SEARCHES, load_code, prediction_ring, read_words, record_cases, slot_target, slot_words,
                     target_words)
from .topcase import Script

# Searches of each build as (case, slot). In the L1/L5 build the L5 search on
# slot 0 and the L1 search on slot 1 sample at once, so one reset ends both.
CASES = {"l1": (("l1", 0),), "l1l5": (("l5", 0), ("l1", 1))}
TIME_BREAK = 5

# The signals are strong enough to clamp cells in both searches, and the L5
# search takes MF_SHIFT 0 so that its matched filter clamps too.
SIGNALS = {"l1": dict(cn0=70.0), "l5": dict(cn0=70.0, mf_shift=0)}

# Band files hold the first 4 ms of the L1 search from block 40 (5 ms of the
# L5 search), and the band drivers send random samples after them.
START_COUNT = 2 * BLOCK * 40
BAND_COUNTS = START_COUNT + 40920 * 4

# A reset must come between these fractions of a millisecond after the last
# millisecond boundary of every search. By then the partial sums of each whole
# millisecond have been through both units (at most 180,048 matched-filter and
# 32,768 cell cycles for two slots), and the next millisecond is not complete.
WINDOW = (0.7, 0.95)


def break_case(case):
    return make_case(case, **dict(SEARCHES[case], **SIGNALS[case]))


def write_cases(build, folder):
    """setup.txt loads the codes and targets once, and search.txt starts every
    search of the build. search.txt can run again after a reset, because it
    rewinds each prediction ring before it fills it. The band files restart
    with the count, so every round sees the same samples."""
    os.makedirs(folder, exist_ok=True)
    setup = Script()
    search = Script()
    setup.comment(f"searches ended by an fe reset, build {build}")
    for case, slot in CASES[build]:
        scenario, target, config = break_case(case)
        scenario.spec.counts = BAND_COUNTS
        name = "l1" if target.band == BAND_L1 else "l5"
        scenario.write_band_file(target.band, os.path.join(folder, f"band_{name}.hex"))
        number = slot_target(build, slot)
        load_code(setup, number, scenario.satellites[0], scenario.spec.satellites[0].prn)
        target_words(setup, number, target, build == "l1l5" and slot == 0)
        search.write(0x1000 + 32 * number + 0x14, 0)
        prediction_ring(search, number, config.segments)
    for case, slot in CASES[build]:
        scenario, target, config = break_case(case)
        slot_words(search, slot, config, target.band)
    setup.save(os.path.join(folder, "setup.txt"))
    search.save(os.path.join(folder, "search.txt"))
    with open(os.path.join(folder, "search.json"), "w") as handle:
        json.dump(dict(build=build, searches=[dict(case=case, slot=slot) for case, slot in CASES[build]]), handle,
                  indent=1)
    with open(os.path.join(folder, "gap.txt"), "w") as handle:
        handle.write(f"{BAND_COUNTS} {1 << 62}\n")
    for case, slot in CASES[build]:
        print(f"search {case} on slot {slot} from block 40")
    return 0


def saturations(case, reset_count):
    """Saturations of the whole milliseconds a search took before a reset at
    reset_count, or None when the reset lies outside WINDOW."""
    scenario, target, config = break_case(case)
    scenario.spec.counts = BAND_COUNTS
    search = Search(target, config)
    scale = 2 if target.band == BAND_L1 else 1
    taken = reset_count // scale - search.first_sample
    done, rest = divmod(taken, MILLISECOND[target.band])
    position = rest / MILLISECOND[target.band]
    print(f"check: {case} search reset {taken} samples in, {done} whole milliseconds and {position:.3f}")
    if taken < 0 or not WINDOW[0] <= position < WINDOW[1]:
        return None
    count = search.samples_needed()
    blocks = -(-count // BLOCK)
    parts = [scenario.tracking_block(target.band, config.start_block + block) for block in range(blocks)]
    result = search.run(np.concatenate([part[0] for part in parts]), np.concatenate([part[1] for part in parts]))
    return sum(result.mf_by_sum[:done]), sum(result.cell_by_sum[:done])


def check_record(folder, record_path, slot, number, reset_count, sat_mf, sat_cell):
    """Compare a record of a search ended by a time break, and the slot's
    saturation registers, with the model.

    The record carries status TIME_BREAK, a zero floor and zero peaks, the
    seed head of the slot's settings and the saturations of every partial sum
    of the milliseconds taken before the reset.
    """
    with open(os.path.join(folder, "search.json")) as handle:
        info = json.load(handle)
    case = next(item["case"] for item in info["searches"] if item["slot"] == slot)
    counted = saturations(case, reset_count)
    if counted is None:
        print(f"check: the reset at count {reset_count} is outside {WINDOW[0]} to {WINDOW[1]} of a millisecond "
              f"of the {case} search, so its saturations are not known")
        return 1
    mf, cell = counted
    scenario, target, config = break_case(case)
    early = SearchResult(floor=0, peaks=[(0, 0, 0, 0)] * 8, cells=None, mf_saturations=mf, cell_saturations=cell)
    mine = record_words(Search(target, config), early, number=number, slot=slot, status=TIME_BREAK)
    seen = read_words(record_path)
    cases, seen = record_cases(mine, seen)
    for name, expected, got in (("SAT_MF", mf, sat_mf), ("SAT_CELL", cell, sat_cell)):
        if expected != got:
            cases.append((name, expected, got))
    print(f"check: {case} search on slot {slot}, record {number}, status {(seen[0] >> 16) & 15} "
          f"(TIME_BREAK is {TIME_BREAK}), saturations {mf} and {cell}")
    for name, expected, got in cases:
        print(f"  {name}: expected {expected}, seen {got}")
    print(f"check: {len(cases)} differences")
    return 1 if cases else 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cpg_model.topbreak")
    commands = parser.add_subparsers(dest="command", required=True)

    write = commands.add_parser("write", help="write the band files, setup and search scripts of the build's searches")
    write.add_argument("--build", choices=("l1", "l1l5"), required=True)
    write.add_argument("--out", required=True)

    check = commands.add_parser("check", help="compare a record of a search ended by a time break")
    check.add_argument("--dir", required=True)
    check.add_argument("--record", required=True, help="the record's 32 words, one per line")
    check.add_argument("--slot", type=int, required=True)
    check.add_argument("--number", type=int, required=True, help="result number the record must carry")
    check.add_argument("--count", type=int, required=True, help="band count at which fe_rst_n went low")
    check.add_argument("--sat-mf", type=int, required=True, help="the slot's SAT_MF after the search")
    check.add_argument("--sat-cell", type=int, required=True, help="the slot's SAT_CELL after the search")

    arguments = parser.parse_args(argv)
    if arguments.command == "write":
        return write_cases(arguments.build, arguments.out)
    if arguments.command == "check":
        return check_record(arguments.dir, arguments.record, arguments.slot, arguments.number, arguments.count,
                            arguments.sat_mf, arguments.sat_cell)
    return 2


if __name__ == "__main__":
    sys.exit(main())
