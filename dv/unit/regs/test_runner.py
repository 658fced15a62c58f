import os
import re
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
    RTL / "regs" / "rwz_regs_llc.sv",
    RTL / "regs" / "rwz_regs.sv",
    RTL / "chk" / "rwz_decode_chk.sv",
    RTL / "chk" / "rwz_regs_chk.sv",
    RTL / "chk" / "rwz_regs_llc_chk.sv",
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
                 "RWZ_ERR_ADDR_HI", "RWZ_ECC_INJ_CTRL", "RWZ_ECC_INJ_MASK_LO", "RWZ_ECC_INJ_MASK_HI",
                 "RWZ_LLC_CTRL", "RWZ_LLC_ERR_INFO", "RWZ_LLC_ERR_ADDR_LO", "RWZ_LLC_ERR_ADDR_HI",
                 "RWZ_LLC_INJ_CTRL", "RWZ_LLC_INJ_MASK_LO", "RWZ_LLC_INJ_MASK_MID", "RWZ_LLC_INJ_MASK_HI"):
        assert defines[name] == getattr(test_regs, name), name
    counters = ["RWZ_CNT_ECC_CORR", "RWZ_CNT_ECC_UNCORR", "RWZ_CNT_DOMAIN", "RWZ_CNT_PROTOCOL",
                "RWZ_CNT_MEM_RD", "RWZ_CNT_MEM_WR", "RWZ_CNT_BYP_DECERR", "RWZ_CNT_CMD_REFUSED"]
    for cls, name in enumerate(counters):
        assert defines[name] == test_regs.RWZ_CNT + 4 * cls, name
    llc_counters = ["RWZ_CNT_LLC_TAG_CORR", "RWZ_CNT_LLC_TAG_UNCORR", "RWZ_CNT_LLC_DATA_CORR",
                    "RWZ_CNT_LLC_DATA_UNCORR"]
    for index, name in enumerate(llc_counters):
        assert defines[name] == test_regs.RWZ_LLC_CNT + 4 * index, name
        assert defines["RWZ_ERR_LLC_" + name[12:].replace("CORR", "CORRECTED")] == 8 + index, name
    assert defines["RWZ_ID_VALUE"] == 0x525A0101
    assert defines["RWZ_IRQ_ENABLE_RESET"] == test_regs.IRQ_ENABLE_RESET
    assert defines["RWZ_IRQ_CMD_DONE"] == test_regs.IRQ_CMD_DONE

    # the class macros reach every class, bit c + 1 of the interrupt registers from class 8 on
    _, functions = header_defines()
    for cls in range(12):
        offset = test_regs.RWZ_CNT + 4 * cls if cls < 8 else test_regs.RWZ_LLC_CNT + 4 * (cls - 8)
        argument, body = functions["RWZ_CNT"]
        assert eval(body, {}, {argument: cls}) == offset, f"RWZ_CNT({cls})"
        argument, body = functions["RWZ_IRQ_ERR"]
        assert eval(body, {}, {argument: cls}) == 1 << (cls if cls < 8 else cls + 1), f"RWZ_IRQ_ERR({cls})"


# HEADER AGAINST THE SPECIFICATION
HEADER_PREFIX = {
    "RWZ_ID": "RWZ_ID_", "RWZ_BUILD": "RWZ_BUILD_", "RWZ_MODE": "RWZ_MODE_", "RWZ_STATUS": "RWZ_STATUS_",
    "RWZ_IRQ_STATUS": "RWZ_IRQ_", "RWZ_RCFG_CMD": "RWZ_RCFG_", "RWZ_MAINT_BASE": "RWZ_", "RWZ_ERR_INFO": "RWZ_ERR_INFO_",
    "RWZ_CNT": "RWZ_CNT_", "RWZ_ECC_INJ_CTRL": "RWZ_ECC_INJ_", "RWZ_ECC_INJ_MASK_HI": "RWZ_ECC_INJ_MASK_HI_",
    "RWZ_DMASK": "RWZ_DMASK_", "RWZ_WIN_BASE": "RWZ_", "RWZ_WIN_CTRL": "RWZ_WIN_CTRL_",
    "RWZ_LLC_CTRL": "RWZ_LLC_CTRL_", "RWZ_LLC_ERR_INFO": "RWZ_LLC_ERR_INFO_", "RWZ_LLC_HIT": "RWZ_LLC_",
    "RWZ_LLC_INJ_CTRL": "RWZ_LLC_INJ_", "RWZ_LLC_INJ_MASK_HI": "RWZ_LLC_INJ_MASK_HI_",
}
# fields whose header name is not the register prefix and field name
HEADER_FIELD = {("RWZ_CNT", "COUNT"): "RWZ_CNT_MAX", ("RWZ_LLC_HIT", "COUNT"): "RWZ_CNT_MAX",
                ("RWZ_LLC_INJ_MASK_HI", "MASK"): "RWZ_LLC_INJ_MASK_HI_MASK"}
# a field that fills the whole register needs no mask of its own
WHOLE_REGISTER = {("RWZ_ECC_INJ_MASK_HI", "MASK")}
# page fields sit at bit 0, and their own shift turns an address into a page number
ADDRESS_SHIFT = {"RWZ_PAGE": "RWZ_PAGE_ADDR_SHIFT"}
ENCODING_PREFIX = {"OP": "RWZ_RCFG_OP_", "MAINT_OP": "RWZ_RCFG_MAINT_", "SCOPE": "RWZ_RCFG_SCOPE_",
                   "TARGET": "RWZ_RCFG_TARGET_"}


def header_defines():
    text = (ROOT / "sw" / "rwz_regs.h").read_text()
    plain = {name: int(value, 0) for name, value in
             re.findall(r"#define\s+(RWZ_\w+)\s+(0x[0-9A-Fa-f]+|\d+)u\b", text)}
    functions = {name: (argument, body.replace("u", "")) for name, argument, body in
                 re.findall(r"#define\s+(RWZ_\w+)\((\w+)\)\s+(\([^\n]*\))", text)}
    return plain, functions


def spec_table(title):
    """Rows of a list-table of the interface specification, cells joined across their lines."""
    text = (ROOT / "doc" / "interface.rst").read_text()
    lines = text[text.index(title):].splitlines()[1:]
    rows = []
    for line in lines:
        if line and not line.startswith(" "):
            break
        if re.match(r"   \* - ", line):
            rows.append([line[7:].strip()])
        elif re.match(r"     - ", line):
            rows[-1].append(line[7:].strip())
        elif line.startswith("       ") and rows:
            rows[-1][-1] += " " + line.strip()
    return rows[1:]


def test_header_offsets_match_spec():
    """Every register of the specification's map sits at its offset in the header, arrays at every index."""
    plain, functions = header_defines()
    checked = 0
    for offset, name, *_ in spec_table(".. list-table::\n   :header-rows: 1\n   :widths: 12 24 10 14 40"):
        register = name.split("[")[0].split(",")[0].strip()
        if "[" not in name:
            assert plain.get(register) == int(offset, 0), f"{register}: header {plain.get(register)}, map {offset}"
            checked += 1
            continue
        # an array: "0x090 + 4(c - 8)" for "RWZ_CNT[c], c = 8..11", indices 0 to 7 where none are given
        variable = name.split("[")[1].split("]")[0]
        bounds = re.search(r"=\s*(\d+)\.\.(\d+)", name)
        indices = range(int(bounds.group(1)), int(bounds.group(2)) + 1) if bounds else range(8)
        expression = re.sub(r"(\d)\s*([a-wyz(])", r"\1*\2", offset)
        argument, body = functions[register]
        for index in indices:
            value = eval(body, {}, {argument: index})
            expected = eval(expression, {}, {variable: index})
            assert value == expected, f"{register}({index}) is {value:#x}, map {offset} gives {expected:#x}"
            checked += 1
    assert checked >= 50, f"only {checked} offsets found in the map"


def test_header_fields_match_spec():
    """Masks, shifts and encodings of the header against the register field table of the specification."""
    import test_regs

    plain, _ = header_defines()
    rows = spec_table(".. list-table:: Register fields")
    assert len(rows) >= 30, f"only {len(rows)} rows read from the register field table"
    missing = []
    for registers, bits, field, description in rows:
        register = registers.split(",")[0].split("[")[0].split(" ")[0]
        high, _, low = bits.partition(":")
        high, low = int(high), int(low or high)
        mask = ((1 << (high - low + 1)) - 1) << low
        if (register, field) in WHOLE_REGISTER:
            continue
        prefix = HEADER_PREFIX[register]
        name = HEADER_FIELD.get((register, field), prefix + field)
        if name in plain and (high == low or name == HEADER_FIELD.get((register, field))):
            assert plain[name] == mask, f"{name} is {plain[name]:#x}, {registers} {field} is bits {bits}"
        elif name + "_MASK" in plain:
            assert plain[name + "_MASK"] == mask, f"{name}_MASK is {plain[name + '_MASK']:#x}, {field} is bits {bits}"
        else:
            missing.append(f"{registers} {field}")
            continue
        if name in ADDRESS_SHIFT:
            page_bit = int(re.search(r"PA\[\d+:(\d+)\]", description).group(1))
            shift = ADDRESS_SHIFT[name]
            assert low == 0 and plain[shift] == page_bit, f"{shift} is {plain[shift]}, {field} holds {description}"
        elif name + "_SHIFT" in plain:
            assert plain[name + "_SHIFT"] == low, f"{name}_SHIFT is {plain[name + '_SHIFT']}, {field} is bits {bits}"
        elif low != 0 and high != low:
            missing.append(f"{registers} {field} shift")
        if register == "RWZ_RCFG_CMD" and field in ENCODING_PREFIX:
            for value, meaning in re.findall(r"(\d+) ([\w-]+)", description):
                if meaning == "reserved":
                    continue
                label = ENCODING_PREFIX[field] + meaning.upper().replace("-INVALIDATE", "_INV")
                assert plain.get(label) == int(value), f"{label} is {plain.get(label)}, {field} {value} is {meaning}"
    assert not missing, f"fields of the specification with no mask or shift in the header: {missing}"

    # defined fields of RWZ_RCFG_CMD, which its readback keeps
    command_fields = sum(plain[name] for name in plain
                         if name.startswith("RWZ_RCFG_") and name.endswith("_MASK"))
    assert command_fields == test_regs.CMD_MASK, f"RWZ_RCFG_CMD fields cover {command_fields:#x}"
