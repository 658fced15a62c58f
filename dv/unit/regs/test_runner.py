import os
import sys
from pathlib import Path

from cocotb_tools.runner import get_runner

sys.path.insert(0, str(Path(__file__).resolve().parents[1]))
import unit_coverage

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[2]
RTL = ROOT / "rtl"

SOURCES = [
    RTL / "pkg" / "rwz_cfg_full_pkg.sv",
    RTL / "pkg" / "rwz_pkg.sv",
    RTL / "ingress" / "rwz_decode.sv",
    RTL / "regs" / "rwz_regs_err_log.sv",
    RTL / "regs" / "rwz_regs.sv",
    RTL / "chk" / "rwz_decode_chk.sv",
    RTL / "chk" / "rwz_regs_chk.sv",
    RTL / "chk" / "rwz_decode_bind.sv",
    RTL / "chk" / "rwz_regs_bind.sv",
    HERE / "rwz_regs_unit_top.sv",
]


def test_regs():
    build_dir = Path(os.environ.get("RWZ_BUILD_DIR", ROOT / "build" / "unit_regs"))
    runner = get_runner("verilator")
    # public access lets the saturation test place a counter near its top
    runner.build(
        sources=SOURCES,
        hdl_toplevel="rwz_regs_unit_top",
        build_args=["--assert", "--public-flat-rw", "-Wno-fatal", "-Wno-DECLFILENAME", "-O2"]
        + unit_coverage.build_args(),
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    results = runner.test(
        test_module="test_regs",
        hdl_toplevel="rwz_regs_unit_top",
        test_dir=build_dir,
        build_dir=build_dir,
        plusargs=unit_coverage.plusargs(build_dir),
        results_xml=str(build_dir / "results.xml"),
        extra_env={"PYTHONPATH": str(HERE)},
        seed=12345,
    )
    from cocotb_tools.check_results import get_results

    total, failed = get_results(results)
    assert failed == 0, f"{failed} of {total} register block tests failed"


def test_header_matches_map():
    """The software header gives every offset and reset value that the testbench takes from the map."""
    import re

    import test_regs

    defines = {}
    for name, value in re.findall(r"#define\s+(RWZ_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", (ROOT / "sw" / "rwz_regs.h").read_text()):
        defines[name] = int(value, 0)
    for name in ("RWZ_ID", "RWZ_BUILD", "RWZ_MODE", "RWZ_STATUS", "RWZ_IRQ_STATUS", "RWZ_IRQ_ENABLE",
                 "RWZ_RCFG_CMD", "RWZ_MAINT_BASE", "RWZ_MAINT_LIMIT", "RWZ_ERR_INFO", "RWZ_ERR_ADDR_LO",
                 "RWZ_ERR_ADDR_HI", "RWZ_ECC_INJ_CTRL", "RWZ_ECC_INJ_MASK_LO", "RWZ_ECC_INJ_MASK_HI"):
        assert defines[name] == getattr(test_regs, name), name
    counters = ["RWZ_CNT_ECC_CORR", "RWZ_CNT_ECC_UNCORR", "RWZ_CNT_DOMAIN", "RWZ_CNT_PROTOCOL",
                "RWZ_CNT_MEM_RD", "RWZ_CNT_MEM_WR", "RWZ_CNT_BYP_DECERR", "RWZ_CNT_CMD_REFUSED"]
    for cls, name in enumerate(counters):
        assert defines[name] == test_regs.RWZ_CNT + 4 * cls, name
    assert defines["RWZ_ID_VALUE"] == 0x525A0100
    assert defines["RWZ_IRQ_ENABLE_RESET"] == 0x102
    assert defines["RWZ_IRQ_CMD_DONE"] == test_regs.IRQ_CMD_DONE
