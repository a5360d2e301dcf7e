"""Top-level searches ended by an fe reset: register scripts and the record check."""
import argparse
import json
import os
import sys

from .acq import Search, SearchResult, record_words
from .acqcase import make_case
from .topacq import (SEARCHES, load_code, prediction_ring, read_words, record_cases, slot_target, slot_words,
                     target_words)
from .topcase import Script

# Searches of each build as (case, slot). In the L1/L5 build the L5 search on
# slot 0 and the L1 search on slot 1 sample at once, so one reset ends both.
CASES = {"l1": (("l1", 0),), "l1l5": (("l5", 0), ("l1", 1))}
TIME_BREAK = 5


def write_cases(build, folder):
    """setup.txt loads the codes and targets once, and search.txt starts every
    search of the build. search.txt can run again after a reset, because it
    rewinds each prediction ring before it fills it."""
    os.makedirs(folder, exist_ok=True)
    setup = Script()
    search = Script()
    setup.comment(f"searches ended by an fe reset, build {build}")
    for case, slot in CASES[build]:
        scenario, target, config = make_case(case, **SEARCHES[case])
        number = slot_target(build, slot)
        load_code(setup, number, scenario.satellites[0], scenario.spec.satellites[0].prn)
        target_words(setup, number, target, build == "l1l5" and slot == 0)
        search.write(0x1000 + 32 * number + 0x14, 0)
        prediction_ring(search, number, config.segments)
    for case, slot in CASES[build]:
        scenario, target, config = make_case(case, **SEARCHES[case])
        slot_words(search, slot, config, target.band)
    setup.save(os.path.join(folder, "setup.txt"))
    search.save(os.path.join(folder, "search.txt"))
    with open(os.path.join(folder, "search.json"), "w") as handle:
        json.dump(dict(build=build, searches=[dict(case=case, slot=slot) for case, slot in CASES[build]]), handle,
                  indent=1)
    for case, slot in CASES[build]:
        print(f"search {case} on slot {slot} from block 40")
    return 0


def check_record(folder, record_path, slot, number):
    """Compare a record of a search ended by a time break with the model's.

    The record carries status TIME_BREAK, a zero floor and zero peaks, and the
    seed head of the slot's settings. The saturation word counts the samples
    taken before the break, which depend on when the reset came, so it is not
    compared.
    """
    with open(os.path.join(folder, "search.json")) as handle:
        info = json.load(handle)
    case = next(item["case"] for item in info["searches"] if item["slot"] == slot)
    scenario, target, config = make_case(case, **SEARCHES[case])
    empty = SearchResult(floor=0, peaks=[(0, 0, 0, 0)] * 8, cells=None, mf_saturations=0, cell_saturations=0)
    mine = record_words(Search(target, config), empty, number=number, slot=slot, status=TIME_BREAK)
    seen = read_words(record_path)
    # the saturation count depends on where the reset falls
    cases, seen = record_cases(mine, seen, skip=(6,))
    print(f"check: {case} search on slot {slot}, record {number}, status {(seen[0] >> 16) & 15} "
          f"(TIME_BREAK is {TIME_BREAK})")
    for name, expected, got in cases:
        print(f"  {name}: expected {expected}, seen {got}")
    print(f"check: {len(cases)} differences")
    return 1 if cases else 0


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cpg_model.topbreak")
    commands = parser.add_subparsers(dest="command", required=True)

    write = commands.add_parser("write", help="write the setup and search scripts of the build's searches")
    write.add_argument("--build", choices=("l1", "l1l5"), required=True)
    write.add_argument("--out", required=True)

    check = commands.add_parser("check", help="compare a record of a search ended by a time break")
    check.add_argument("--dir", required=True)
    check.add_argument("--record", required=True, help="the record's 32 words, one per line")
    check.add_argument("--slot", type=int, required=True)
    check.add_argument("--number", type=int, required=True, help="result number the record must carry")

    arguments = parser.parse_args(argv)
    if arguments.command == "write":
        return write_cases(arguments.build, arguments.out)
    if arguments.command == "check":
        return check_record(arguments.dir, arguments.record, arguments.slot, arguments.number)
    return 2


if __name__ == "__main__":
    sys.exit(main())
