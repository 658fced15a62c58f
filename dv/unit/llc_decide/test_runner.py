import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_coverage

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"

def sources():
    """The formal build's packages and the decision with its replacement and pLRU units. The bound
    checker takes the pipeline's clock, so it runs in the pipeline's testbench, and the formal proof
    covers the decision alone."""
    names = ["pkg/rwz_cfg_formal_pkg.sv", "pkg/rwz_pkg.sv", "llc/rwz_llc_replace.sv",
             "llc/rwz_llc_plru_touch.sv", "llc/rwz_llc_decide.sv"]
    return [RTL / name for name in names]


def test_llc_decide():
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", ROOT / "build" / "unit_llc_decide"))
    runner = get_runner("verilator")
    runner.build(
        sources=sources(),
        hdl_toplevel="rwz_llc_decide",
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "-O2"] + unit_coverage.build_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_llc_decide",
        hdl_toplevel="rwz_llc_decide",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=unit_coverage.plusargs(build_dir),
        results_xml=str(build_dir / "results.xml"),
        extra_env={"PYTHONPATH": str(HERE)},
        seed=12345,
    )
    from cocotb_tools.check_results import get_results

    total, failed = get_results(results)
    assert total > 0, "no LLC decision test ran"
    assert failed == 0, f"{failed} of {total} LLC decision tests failed"
