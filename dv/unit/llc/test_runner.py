import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_coverage

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"

CHECKERS = [RTL / "chk" / "rwz_ram_1p_chk.sv", RTL / "chk" / "rwz_ram_1p_bind.sv"]


def read_filelist(path):
    base = Path(path).parent
    return [base / line.strip() for line in Path(path).read_text().splitlines()
            if line.strip() and not line.startswith("//")]


def sources():
    """The full build's package, library and LLC files, the macro models, the checkers and the unit top."""
    files = read_filelist(RTL / "rwz_full.f") + read_filelist(RTL / "rwz_sim.f")
    files = [f for f in files if f.parent.name in ("pkg", "lib", "llc", "models")]
    return files + CHECKERS + [HERE / "rwz_llc_unit_top.sv"]


def test_llc():
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", ROOT / "build" / "unit_llc"))
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="rwz_llc_unit_top",
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "-O2"] + unit_coverage.build_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_llc",
        hdl_toplevel="rwz_llc_unit_top",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=unit_coverage.plusargs(build_dir),
        results_xml=str(build_dir / "results.xml"),
        extra_env={"PYTHONPATH": str(HERE)},
        seed=12345,
    )
    from cocotb_tools.check_results import get_results

    total, failed = get_results(results)
    assert total > 0, "no LLC unit test ran"
    assert failed == 0, f"{failed} of {total} LLC unit tests failed"
