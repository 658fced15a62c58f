#!/usr/bin/env python3
import argparse
import datetime
import os
import re
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

import run

RANDOM_TESTS = (
    "test_random_seed_1", "test_random_seed_2", "test_random_seed_3", "test_random_hot_set",
    "test_random_private", "test_random_long_stalls",
    "test_rcfg_random_move", "test_rcfg_random_move_strict", "test_rcfg_random_window", "test_rcfg_random_maint",
    "test_rcfg_reset_mid_move", "test_rcfg_reset_mid_window", "test_rcfg_reset_mid_maint",
    "test_move_writeback_crossing_sweep_bi", "test_dr10_move_drain",
    "test_bypass_random_mixed", "test_bypass_reset_mid_traffic",
    "test_dr7_reset_mid_traffic",
    "test_sweep_rate_random_traffic", "test_sweep_rate_one_subarray", "test_sweep_rate_odd_subarray",
    "test_random_llc_fits", "test_random_llc_overflow", "test_random_llc_far",
    "test_random_llc_small_footprint_writebacks",
    "test_llc_maint_clean_random_traffic", "test_llc_maint_clean_inv_random_traffic",
)

FIRST_ERROR = re.compile(r"(AssertionError|Error|error|FAIL)")


def first_failure(log):
    """The first checker or assertion message of a failed run, cut to one line."""
    text = log.read_text(errors="replace") if log.exists() else ""
    for line in text.splitlines():
        if "AssertionError" in line or " ERROR " in line:
            return " ".join(line.split())[:300]
    for line in text.splitlines():
        if FIRST_ERROR.search(line):
            return " ".join(line.split())[:300]
    return "no results and no error message in the log"


def earlier_result(work):
    """pass or fail from a finished run's results.xml, None when there is none."""
    results = work / "results.xml"
    if not results.exists():
        return None
    cases = list(ElementTree.parse(results).iter("testcase"))
    failed = not cases or any(case.find("failure") is not None or case.find("error") is not None for case in cases)
    return "fail" if failed else "pass"


def sweep_one(name, module, seed, work, resume, stop_at):
    if resume:
        status = earlier_result(work)
        if status:
            return status, 0.0, work / "sim.log"
    if stop_at and datetime.datetime.now() >= stop_at:
        return "skipped", 0.0, work / "sim.log"
    _, status, seconds, log = run.run_one(name, module, seed, None, work)
    return status, seconds, log


def parse_counts(text):
    counts = {}
    for item in filter(None, text.split(",")):
        name, _, number = item.partition("=")
        counts[name] = int(number)
    return counts


def main():
    parser = argparse.ArgumentParser(
        description="Runs the random top-level tests on many seeds, each run in its own folder under "
                    "<build>/seeds/<test>/seed<N>, and prints pass or fail per test and seed.")
    parser.add_argument("tests", nargs="*", default=list(RANDOM_TESTS))
    parser.add_argument("--seeds", type=int, default=30, help="number of seeds per test")
    parser.add_argument("--first", type=int, default=1, help="first seed")
    parser.add_argument("--limit", default="", metavar="TEST=N,...",
                        help="run only N seeds of TEST, for the longest tests when time is short")
    parser.add_argument("--resume", action="store_true", help="keep the results of runs that already finished")
    parser.add_argument("--stop-at", metavar="HH:MM", help="start no run after this time of day")
    parser.add_argument("-j", "--jobs", type=int, default=2)
    parser.add_argument("--build-dir", help="build folder, default $RWZ_DV_BUILD or build/dv")
    parser.add_argument("--no-build", action="store_true")
    options = parser.parse_args()
    if options.build_dir:
        os.environ["RWZ_DV_BUILD"] = str(Path(options.build_dir).resolve())

    catalogue = run.discover()
    unknown = [name for name in options.tests if name not in catalogue]
    if unknown:
        print(f"unknown tests: {' '.join(unknown)}")
        return 2
    limits = parse_counts(options.limit)
    stop_at = None
    if options.stop_at:
        hour, minute = map(int, options.stop_at.split(":"))
        stop_at = datetime.datetime.now().replace(hour=hour, minute=minute, second=0, microsecond=0)
    if not options.no_build:
        run.build()

    # seed-major order, so a sweep cut short has covered every test on its first seeds
    jobs = []
    for offset in range(options.seeds):
        for name in options.tests:
            if offset < limits.get(name, options.seeds):
                jobs.append((name, options.first + offset))
    root = run.build_dir() / "seeds"
    outcomes = {}
    started = time.time()
    with ThreadPoolExecutor(max_workers=max(1, options.jobs)) as pool:
        futures = {pool.submit(sweep_one, name, catalogue[name], seed, root / name / f"seed{seed}", options.resume,
                               stop_at): (name, seed) for name, seed in jobs}
        for future in as_completed(futures):
            name, seed = futures[future]
            status, seconds, log = future.result()
            if status == "skipped":
                continue
            outcomes[(name, seed)] = status
            reason = "" if status == "pass" else "  " + first_failure(log)
            print(f"{status.upper():5} {name:40} seed {seed:3} {seconds:7.1f} s  {log}{reason}", flush=True)

    print(f"\n{len(outcomes)} of {len(jobs)} runs done in {(time.time() - started) / 60:.1f} minutes")
    print(f"{'test':40} {'seeds':>5} {'pass':>5}  failing seeds")
    for name in options.tests:
        seeds = sorted(seed for test, seed in outcomes if test == name)
        failing = [seed for seed in seeds if outcomes[(name, seed)] != "pass"]
        print(f"{name:40} {len(seeds):5} {len(seeds) - len(failing):5}  {' '.join(map(str, failing)) or '-'}")
    failed = sum(1 for status in outcomes.values() if status != "pass")
    print(f"{len(outcomes) - failed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
