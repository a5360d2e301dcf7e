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
    check.add_argument("--loop-log", help="loop registers the testbench read after the run")

    search = commands.add_parser("search", help="write a top-level search on slot 0 and its scripts")
    search.add_argument("--case", choices=("l1", "l5"), required=True)
    search.add_argument("--build", choices=("l1", "l1l5"), required=True)
    search.add_argument("--out", required=True)
    search.add_argument("--handover", action="store_true",
                        help="also set up a channel for a handover (0 on L1, 24 on L5)")
    search.add_argument("--gap-ms", type=float, default=0.0,
                        help="leave the band samples out for this long after the search")

    commands.add_parser("search-pair", help="write an L5 search on slot 0 and an L1 search on slot 1 at once") \
        .add_argument("--out", required=True)

    search_check = commands.add_parser("search-check", help="compare a result record with the model")
    search_check.add_argument("--dir", required=True)
    search_check.add_argument("--record", required=True, help="the record's 32 words, one per line")
    search_check.add_argument("--number", type=int, default=0, help="result number of the record")
    search_check.add_argument("--slot", type=int, default=0)
    search_check.add_argument("--map", help="the map's beats, one per line, to compare as well")

    handover = commands.add_parser("handover-check", help="compare the records of a handed-over channel")
    handover.add_argument("--dir", required=True)
    handover.add_argument("--record", required=True)
    handover.add_argument("--peak", type=int, default=0)
    handover.add_argument("--block", type=int, required=True, help="armed block (LAST_BLOCK)")
    handover.add_argument("--records", required=True)
    handover.add_argument("--last-count", type=int, required=True)
    handover.add_argument("--first-epoch", type=int, default=0)
    handover.add_argument("--first-count", type=int, default=0)
    handover.add_argument("--word", type=int, default=0, help="aiding word staged for the handover")
    handover.add_argument("--disc", help="ring 132 entries of the channel, one a line")

    time_check = commands.add_parser("time-check", help="compare PPS and event tags of a run log with the model")
    time_check.add_argument("--log", required=True, help="the testbench's time log")

    aiding_start = commands.add_parser("aiding-start", help="write the START and timed scripts of an aiding test")
    aiding_start.add_argument("--dir", required=True, help="folder holding scenario.json")
    aiding_start.add_argument("--block", type=int, required=True, help="L1 start block")

    aiding_check = commands.add_parser("aiding-check", help="compare discriminator records and registers")
    aiding_check.add_argument("--dir", required=True)
    aiding_check.add_argument("--block", type=int, required=True, help="L1 start block")
    aiding_check.add_argument("--disc", required=True, help="ring 132 entries, one a line")
    aiding_check.add_argument("--meas", required=True, help="measurement records, one a line")
    aiding_check.add_argument("--regs", required=True, help="registers read during the run, tag and value")
    aiding_check.add_argument("--first-epoch", type=int, default=0)

    stats_band = commands.add_parser("stats-band", help="write band files for the statistics tests")
    stats_band.add_argument("--build", choices=("l1", "l1l5"), required=True)
    stats_band.add_argument("--out", required=True)
    stats_band.add_argument("--counts", type=int, required=True)
    stats_band.add_argument("--seed", type=int, default=1)
    stats_band.add_argument("--no-gaps", action="store_true", help="every sample present")

    stats_check = commands.add_parser("stats-check", help="compare statistics banks with the model")
    stats_check.add_argument("--dir", required=True, help="folder holding the band files")
    stats_check.add_argument("--banks", required=True, help="the testbench's bank log")

    vector = commands.add_parser("vector", help="write a vector-tracking aiding run and its band files")
    vector.add_argument("--kind", choices=("fetch_all", "record_load", "vector_loop"), required=True)
    vector.add_argument("--build", choices=("l1", "l1l5"), required=True)
    vector.add_argument("--out", required=True)
    vector.add_argument("--seed", type=int)
    vector.add_argument("--ms", type=int, help="length in milliseconds instead of the run's own")

    vector_start = commands.add_parser("vector-start", help="write the START script of a vector run")
    vector_start.add_argument("--dir", required=True)
    vector_start.add_argument("--block", type=int, required=True, help="L1 start block")

    vector_segments = commands.add_parser("vector-segments", help="write every channel's fetched segment")
    vector_segments.add_argument("--dir", required=True)
    vector_segments.add_argument("--block-l1", type=int, required=True, help="BLOCK_L1 as read")
    vector_segments.add_argument("--block-l5", type=int, required=True, help="BLOCK_L5 as read")

    vector_search = commands.add_parser("vector-search", help="write a search with map output on slot 0")
    vector_search.add_argument("--dir", required=True)
    vector_search.add_argument("--block", type=int, required=True, help="L1 start block of the search")

    vector_check = commands.add_parser("vector-check", help="check the measurement records of a vector run")
    vector_check.add_argument("--dir", required=True)
    vector_check.add_argument("--records", required=True)
    vector_check.add_argument("--last-count", type=int, required=True)
    vector_check.add_argument("--first-epoch", type=int, default=0)
    vector_check.add_argument("--from-count", type=int, default=0, help="closed loop: first count judged")

    mit = commands.add_parser("mit-vectors", help="write the vectors of one mitigation stage")
    mit.add_argument("--stage", choices=("blank", "notch", "requant"), required=True)
    mit.add_argument("--seed", type=int, default=1)
    mit.add_argument("--out", required=True)
    mit.add_argument("--length", type=int, default=20000, help="counts")
    mit.add_argument("--band", choices=("L1", "L5"), default="L1", help="block size of the stage")
    mit.add_argument("--tone-mhz", type=float, default=0.4)
    mit.add_argument("--tone-amp", type=float, default=4.0, help="tone amplitude in levels")
    mit.add_argument("--noise", type=float, default=2.0, help="noise deviation per part in levels")
    mit.add_argument("--pulses", type=int, default=20)
    mit.add_argument("--pulse-len", type=int, default=30, help="longest pulse in counts")
    mit.add_argument("--pulse-amp", type=float, default=14.0, help="pulse amplitude in levels")
    mit.add_argument("--missing", type=int, default=10, help="runs of missing counts")
    mit.add_argument("--missing-len", type=int, default=40, help="longest run of missing counts")
    mit.add_argument("--restarts", type=int, default=2)
    mit.add_argument("--configs", type=int, default=4, help="configuration changes at random block starts")
    mit.add_argument("--start-count", type=int, default=0)
    mit.add_argument("--wide", action="store_true", help="notch and requantizer inputs over the 16-bit range")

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
                             arguments.allow_missing, arguments.first_count, arguments.first_epoch,
                             arguments.loop_log)
    if arguments.command == "search":
        from .topacq import write_search
        return write_search(arguments.case, arguments.build, arguments.out, arguments.handover, arguments.gap_ms)
    if arguments.command == "search-pair":
        from .topacq import write_search_pair
        return write_search_pair(arguments.out)
    if arguments.command == "search-check":
        from .topacq import check_search
        return check_search(arguments.dir, arguments.record, arguments.number, arguments.slot, arguments.map)
    if arguments.command == "handover-check":
        from .topacq import check_handover
        return check_handover(arguments.dir, arguments.record, arguments.peak, arguments.block,
                              arguments.records, arguments.last_count, arguments.first_epoch,
                              arguments.first_count, arguments.word, arguments.disc)
    if arguments.command == "time-check":
        from .timebase import check_log
        return check_log(arguments.log)
    if arguments.command == "aiding-start":
        from .topaiding import write_scripts
        return write_scripts(arguments.dir, arguments.block)
    if arguments.command == "aiding-check":
        from .topaiding import check as check_aiding
        return check_aiding(arguments.dir, arguments.block, arguments.disc, arguments.meas, arguments.regs,
                            arguments.first_epoch)
    if arguments.command == "stats-band":
        from .stats import write_band_files
        return write_band_files(arguments.build, arguments.out, arguments.counts, arguments.seed,
                                not arguments.no_gaps)
    if arguments.command == "stats-check":
        from .stats import check_banks
        return check_banks(arguments.dir, arguments.banks)
    if arguments.command == "vector":
        from .vector import write_vector
        return write_vector(arguments.kind, arguments.build, arguments.out, arguments.seed, arguments.ms)
    if arguments.command == "vector-start":
        from .vector import start_vector
        return start_vector(arguments.dir, arguments.block)
    if arguments.command == "vector-segments":
        from .vector import fetch_segments
        return fetch_segments(arguments.dir, arguments.block_l1, arguments.block_l5)
    if arguments.command == "vector-search":
        from .vector import search_script
        return search_script(arguments.dir, arguments.block)
    if arguments.command == "vector-check":
        from .vector import check_vector
        return check_vector(arguments.dir, arguments.records, arguments.last_count, arguments.first_epoch,
                            arguments.from_count)
    if arguments.command == "mit-vectors":
        from .mitigation import Scenario, write_stage_vectors
        scenario = Scenario(length=arguments.length, band=arguments.band, tone_mhz=arguments.tone_mhz,
                            tone_amp=arguments.tone_amp, noise=arguments.noise, pulses=arguments.pulses,
                            pulse_len=arguments.pulse_len, pulse_amp=arguments.pulse_amp,
                            missing=arguments.missing, missing_len=arguments.missing_len,
                            restarts=arguments.restarts, configs=arguments.configs,
                            start_count=arguments.start_count, wide=arguments.wide)
        return write_stage_vectors(arguments.stage, arguments.seed, arguments.out, scenario)
    return 2


if __name__ == "__main__":
    sys.exit(main())
