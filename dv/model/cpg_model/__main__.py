"""Command-line entry points of the reference model."""
import argparse
import sys


def main(argv=None):
    parser = argparse.ArgumentParser(prog="cpg_model")
    commands = parser.add_subparsers(dest="command", required=True)

    lane = commands.add_parser("lane-cases", help="write correlator lane cases")
    lane.add_argument("--out", required=True, help="folder that receives one folder per case")
    lane.add_argument("names", nargs="*", help="cases to write (all by default)")

    commands.add_parser("selftest", help="check the model against its literal reference")

    acq = commands.add_parser("acq-cases", help="write search cases for the acquisition testbench")
    acq.add_argument("--out", required=True)
    acq.add_argument("names", nargs="*")

    scenario = commands.add_parser("scenario", help="write a top-level scenario and its band files")
    scenario.add_argument("--name", required=True)
    scenario.add_argument("--build", choices=("l1", "l1l5"), required=True)
    scenario.add_argument("--out", required=True)
    scenario.add_argument("--seed", type=int)
    scenario.add_argument("--ms", type=int, help="length in milliseconds instead of the scenario's own")

    start = commands.add_parser("start", help="write the register script that starts the channels")
    start.add_argument("--dir", required=True, help="folder holding scenario.json")
    start.add_argument("--block", type=int, required=True, help="L1 start block")

    check = commands.add_parser("check", help="compare saved measurement records with the model")
    check.add_argument("--dir", required=True)
    check.add_argument("--block", type=int, required=True, help="L1 start block")
    check.add_argument("--records", required=True)
    check.add_argument("--last-count", type=int, required=True, help="receiver count the run reached")
    check.add_argument("--bias-limit", type=float, help="largest code-phase bias allowed, chips")
    check.add_argument("--lost", type=int, nargs=2, action="append", default=[],
                       metavar=("FIRST", "LAST"), help="counts where samples may have been lost")
    check.add_argument("--allow-missing", type=int, nargs=2, metavar=("FIRST", "LAST"),
                       help="epochs that may have no record")
    check.add_argument("--first-count", type=int, default=0, help="ignore records before this count")
    check.add_argument("--first-epoch", type=int, default=0, help="first epoch reported after the enable")

    arguments = parser.parse_args(argv)
    if arguments.command == "lane-cases":
        from .lanecase import write_cases
        return 1 if write_cases(arguments.out, arguments.names) else 0
    if arguments.command == "acq-cases":
        from .acqcase import write_cases as write_acq
        return 1 if write_acq(arguments.out, arguments.names) else 0
    if arguments.command == "selftest":
        from .selftest import main as selftest
        return selftest()
    if arguments.command == "scenario":
        from .topcase import write_scenario
        return write_scenario(arguments.name, arguments.build, arguments.out, arguments.seed, arguments.ms)
    if arguments.command == "start":
        from .topcase import start_script
        return start_script(arguments.dir, arguments.block)
    if arguments.command == "check":
        from .topcase import check_records
        return check_records(arguments.dir, arguments.block, arguments.records, arguments.last_count,
                             arguments.bias_limit, [tuple(pair) for pair in arguments.lost],
                             arguments.allow_missing, arguments.first_count, arguments.first_epoch)
    return 2


if __name__ == "__main__":
    sys.exit(main())
