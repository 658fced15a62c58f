#!/usr/bin/env python3
"""Builds the reconfiguration engine and the sweep walker on Verilator and runs their tests."""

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
    "sweep/rwz_sweep_cursor.sv", "sweep/rwz_sweep.sv", "rcfg/rwz_rcfg_domains.sv",
    "rcfg/rwz_rcfg.sv", "chk/rwz_sweep_chk.sv", "chk/rwz_sweep_cursor_chk.sv",
    "chk/rwz_sweep_lag_chk.sv",
    "chk/rwz_sweep_bind.sv", "chk/rwz_rcfg_chk.sv", "chk/rwz_rcfg_bind.sv",
]


def sources(build):
    files = [RTL / "pkg" / f"rwz_cfg_{build}_pkg.sv", RTL / "pkg" / "rwz_pkg.sv",
             RTL / "lib" / "rwz_fifo.sv"]
    files += [RTL / name for name in UNIT_FILES]
    files.append(Path(__file__).parent / "rwz_rcfg_tb.sv")
    return files


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", default="full", choices=["full", "layout", "formal"])
    parser.add_argument("--out", default=str(ROOT / "build" / "unit_rcfg"))
    parser.add_argument("--test", default=None)
    parser.add_argument("--seed-offset", default="0")
    parser.add_argument("--long", action="store_true", help="also run the epoch wrap test")
    args = parser.parse_args()

    out = Path(args.out) / args.build
    runner = get_runner("verilator")
    runner.build(sources=sources(args.build), hdl_toplevel="rwz_rcfg_tb", build_dir=out,
                 build_args=["--assert", "-Wno-DECLFILENAME", "-Wno-UNUSEDPARAM"] + unit_coverage.build_args(),
                 always=True)
    results = runner.test(test_module="test_rcfg", hdl_toplevel="rwz_rcfg_tb", build_dir=out,
                          test_dir=Path(__file__).parent, testcase=args.test,
                          extra_env={"RWZ_BUILD": args.build, "RWZ_SEED_OFFSET": args.seed_offset,
                                     "RWZ_LONG_TESTS": "1" if args.long else "0"},
                          plusargs=unit_coverage.plusargs(out), results_xml=str(out / "results.xml"))
    tests, failures = get_results(results)
    print(f"{args.build}: {tests} tests, {failures} failed")
    return 1 if failures or tests == 0 else 0


if __name__ == "__main__":
    os.chdir(Path(__file__).parent)
    sys.exit(main())
