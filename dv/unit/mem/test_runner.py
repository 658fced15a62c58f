import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_coverage

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"

CHECKERS = [RTL / "chk" / "rwz_mem_master_chk.sv", RTL / "chk" / "rwz_mem_master_bind.sv"]


def read_filelist(path):
    base = Path(path).parent
    return [base / line.strip() for line in Path(path).read_text().splitlines()
            if line.strip() and not line.startswith("//")]


def sources():
    """The build's package, library and memory master files, the macro model and the checker."""
    filelist = os.environ.get("RWZ_FILELIST", str(RTL / "rwz_full.f"))
    files = read_filelist(filelist) + read_filelist(RTL / "rwz_sim.f")
    files = [f for f in files if f.parent.name in ("pkg", "lib", "mem", "models")]
    return files + CHECKERS


def test_mem_master():
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", ROOT / "build" / "unit_mem"))
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="rwz_mem_master",
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "-Wno-UNUSEDPARAM", "-O2"]
        + unit_coverage.build_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_mem_master",
        hdl_toplevel="rwz_mem_master",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=unit_coverage.plusargs(build_dir),
        results_xml=str(build_dir / "results.xml"),
        extra_env={"PYTHONPATH": str(Path(__file__).parent),
                   "RWZ_SEED_OFFSET": os.environ.get("RWZ_SEED_OFFSET", "0"),
                   "RWZ_TRK_ENTRIES": os.environ.get("RWZ_TRK_ENTRIES", "64")},
        seed=12345,
    )
    from cocotb_tools.check_results import get_results

    total, failed = get_results(results)
    assert failed == 0, f"{failed} of {total} memory master tests failed"
