import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_coverage

ROOT = Path(__file__).resolve().parents[3]
RTL = ROOT / "rtl"

# unit top, its sources below rtl/, and the cocotb module that drives it
UNITS = {
    "rwz_rsp_router": (["rsp/rwz_rsp_relcomp_queue.sv", "rsp/rwz_rsp_core_port.sv", "rsp/rwz_rsp_router.sv",
                        "chk/rwz_rsp_router_chk.sv", "chk/rwz_rsp_router_bind.sv"], "test_rsp_router"),
    "rwz_ingress": (["ingress/rwz_ing_req_queue.sv", "ingress/rwz_ing_req_arb.sv",
                     "ingress/rwz_ing_hold_arb.sv", "ingress/rwz_ing_rel_stage.sv",
                     "ingress/rwz_ing_srsp_stage.sv", "ingress/rwz_ingress.sv", "chk/rwz_ingress_chk.sv",
                     "chk/rwz_ingress_bind.sv"], "test_ingress"),
    "rwz_snp_eng": (["lib/rwz_group_rr_arb.sv", "snp/rwz_snp_send.sv", "snp/rwz_snp_eng.sv",
                     "chk/rwz_snp_eng_chk.sv", "chk/rwz_snp_eng_bind.sv"], "test_snp_eng"),
}


def sources(unit_files):
    cfg = os.environ.get("RWZ_CFG", "full")
    common = [f"pkg/rwz_cfg_{cfg}_pkg.sv", "pkg/rwz_pkg.sv", "lib/rwz_fifo.sv", "lib/rwz_rr_arb.sv",
              "lib/rwz_shift_queue.sv"]
    return [RTL / name for name in common + unit_files]


@pytest.mark.parametrize("top", sorted(UNITS))
def test_unit(top):
    unit_files, module = UNITS[top]
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", ROOT / "build" / "unit_ingress")) / top
    runner = get_runner("verilator")
    runner.build(
        sources=sources(unit_files),
        hdl_toplevel=top,
        build_args=["--assert", "-Wno-fatal", "-Wno-DECLFILENAME", "-Wno-UNUSEDPARAM", "-O2"]
        + unit_coverage.build_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module=module,
        hdl_toplevel=top,
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=unit_coverage.plusargs(build_dir),
        results_xml=str(build_dir / "results.xml"),
        extra_env={"PYTHONPATH": str(Path(__file__).parent)},
        seed=4242,
    )
    from cocotb_tools.check_results import get_results

    total, failed = get_results(results)
    assert total > 0, f"no {top} test ran"
    assert failed == 0, f"{failed} of {total} {top} tests failed"
