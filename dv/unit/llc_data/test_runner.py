import os
import sys
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_coverage

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"
CFG = os.environ.get("RWZ_CFG", "formal")

CHECKERS = [RTL / "chk" / name for name in ("rwz_llc_data_chk.sv", "rwz_llc_data_bind.sv", "rwz_ram_1p_chk.sv",
                                            "rwz_ram_1p_bind.sv")]


def read_filelist(path):
    base = Path(path).parent
    return [base / line.strip() for line in Path(path).read_text().splitlines()
            if line.strip() and not line.startswith("//")]


def sources():
    """The build's package, library and LLC files, the macro models and the checker."""
    files = read_filelist(RTL / f"rwz_{CFG}.f") + read_filelist(RTL / "rwz_sim.f")
    files = [f for f in files if f.parent.name in ("pkg", "lib", "llc", "models")]
    return files + CHECKERS


def test_llc_data():
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", ROOT / "build" / "unit_llc_data")) / CFG
    if "RWZ_BUILD_JOBS" in os.environ:
        cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ["RWZ_BUILD_JOBS"])
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="rwz_llc_data",
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "-Wno-UNUSEDPARAM", "-O2"]
        + unit_coverage.build_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_llc_data",
        hdl_toplevel="rwz_llc_data",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=unit_coverage.plusargs(build_dir),
        results_xml=str(build_dir / "results.xml"),
        extra_env={"PYTHONPATH": str(Path(__file__).parent), "RWZ_CFG": CFG,
                   "RWZ_SEED_OFFSET": os.environ.get("RWZ_SEED_OFFSET", "0")},
        seed=12345,
        test_filter=os.environ.get("RWZ_TEST_FILTER"),
    )
    from cocotb_tools.check_results import get_results

    total, failed = get_results(results)
    assert failed == 0, f"{failed} of {total} LLC data unit tests failed"
