#!/usr/bin/env python3
"""Builds the snoop-filter pipeline on Verilator and runs its cocotb tests for one build."""

import argparse
import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_coverage

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"

UNIT_FILES = [
    "sf/rwz_sf_pkg.sv", "sf/rwz_sf_sharer_count.sv", "sf/rwz_sf_replace.sv", "sf/rwz_sf_lookup.sv",
    "sf/rwz_sf_second_lookup.sv", "sf/rwz_sf_err_capture.sv", "sf/rwz_sf_lane.sv",
    "sf/rwz_sf_stage_a.sv", "sf/rwz_sf_tag_array.sv", "sf/rwz_sf_plru_array.sv",
    "llc/rwz_llc_tag_array.sv", "sf/rwz_sf_pipe.sv", "llc/rwz_llc_replace.sv",
    "llc/rwz_llc_plru_touch.sv", "llc/rwz_llc_decide.sv", "models/fakeregfile_128x64.sv",
    "chk/rwz_sf_pipe_chk.sv", "chk/rwz_sf_pipe_bind.sv", "chk/rwz_llc_tag_chk.sv",
    "chk/rwz_llc_tag_bind.sv", "chk/rwz_sf_pipe_llc_chk.sv", "chk/rwz_sf_pipe_llc_bind.sv",
    "chk/rwz_llc_decide_chk.sv", "chk/rwz_llc_decide_bind.sv",
]


def sources(build):
    listed = []
    for line in (RTL / f"rwz_{build}.f").read_text().split():
        if line.startswith(("pkg/", "lib/")) and line not in listed:
            listed.append(line)
    listed += [name for name in UNIT_FILES if name not in listed]
    return [RTL / name for name in listed]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="full", choices=["full", "layout", "formal"])
    parser.add_argument("--out", default=str(ROOT / "build" / "sf_pipe"))
    parser.add_argument("--test", default=None)
    parser.add_argument("--seed-offset", default="0")
    args = parser.parse_args()

    out = Path(args.out) / args.build
    runner = get_runner("verilator")
    runner.build(sources=sources(args.build), hdl_toplevel="rwz_sf_pipe", build_dir=out,
                 build_args=["--assert", "--public-flat-rw", "-Wno-DECLFILENAME",
                             "-Wno-UNUSEDPARAM"] + unit_coverage.build_args(), always=True)
    results = runner.test(test_module="test_sf_pipe", hdl_toplevel="rwz_sf_pipe", build_dir=out,
                          test_dir=Path(__file__).parent, testcase=args.test,
                          extra_env={"RWZ_BUILD": args.build, "SF_SEED_OFFSET": args.seed_offset},
                          plusargs=unit_coverage.plusargs(out), results_xml=str(out / "results.xml"))
    tests, failures = get_results(results)
    print(f"{args.build}: {tests} tests, {failures} failed")
    return 1 if failures or tests == 0 else 0


if __name__ == "__main__":
    os.chdir(Path(__file__).parent)
    sys.exit(main())
