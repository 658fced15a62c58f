import random

import cocotb

from common import seed, top_test, watchdog
from env.channels import REL_WRITE_BACK, RSP_DATA_E, RSP_DATA_S, make_line
from env.firmware import RWZ_BUILD, RWZ_IRQ_ENABLE, RWZ_RCFG_CMD
from env.l1_model import L1Config
from test_llc_common import (
    BUILD_WITH_SLICE, CMD_READBACK_WITH_SLICE, IRQ_ENABLE_WITH_SLICE, RWZ_LLC_CNT, RWZ_LLC_CTRL, RWZ_LLC_DIRTY_EVICT,
    RWZ_LLC_ERR_ADDR_HI, RWZ_LLC_ERR_ADDR_LO, RWZ_LLC_ERR_INFO, RWZ_LLC_HIT, RWZ_LLC_INJ_CTRL, RWZ_LLC_INJ_MASK_HI,
    RWZ_LLC_INJ_MASK_LO, RWZ_LLC_INJ_MASK_MID, RWZ_LLC_MISS, TARGET_LLC, start_slice,
)

RESET_ZERO = [RWZ_LLC_CTRL, RWZ_LLC_ERR_INFO, RWZ_LLC_ERR_ADDR_LO, RWZ_LLC_ERR_ADDR_HI, RWZ_LLC_INJ_CTRL,
              RWZ_LLC_INJ_MASK_LO, RWZ_LLC_INJ_MASK_MID, RWZ_LLC_INJ_MASK_HI]
RESET_ZERO += [RWZ_LLC_CNT + 4 * index for index in range(4)]
RESET_ZERO += [offset + 4 * bank for offset in (RWZ_LLC_HIT, RWZ_LLC_MISS, RWZ_LLC_DIRTY_EVICT) for bank in (0, 1)]

READ_WRITE = {RWZ_LLC_CTRL: 0x1, RWZ_LLC_INJ_MASK_LO: 0xFFFFFFFF, RWZ_LLC_INJ_MASK_MID: 0xFFFFFFFF,
              RWZ_LLC_INJ_MASK_HI: 0xFF, RWZ_LLC_INJ_CTRL: 0x76}


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_registers(dut):
    rng = random.Random(seed() * 61 + 3)
    lines = [make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 64)) for _ in range(256)]
    lines = list(dict.fromkeys(lines))
    bench, llc = await start_slice(dut, lines)
    fw = llc.fw
    build = await fw.read(RWZ_BUILD)
    llc.expect(build == BUILD_WITH_SLICE, f"RWZ_BUILD reads {build:#010x}, expected {BUILD_WITH_SLICE:#010x}")
    enable = await fw.read(RWZ_IRQ_ENABLE)
    llc.expect(enable == IRQ_ENABLE_WITH_SLICE, f"RWZ_IRQ_ENABLE resets to {enable:#x}, "
                                                f"expected {IRQ_ENABLE_WITH_SLICE:#x}")
    for offset in RESET_ZERO:
        value = await llc.read(offset)
        llc.expect(value == 0, f"LLC register {offset:#05x} resets to {value:#x}, expected 0")

    # read and write access
    for offset, mask in READ_WRITE.items():
        await llc.write(offset, 0xFFFFFFFF if offset != RWZ_LLC_INJ_CTRL else mask)
        value = await llc.read(offset)
        llc.expect(value == mask, f"LLC register {offset:#05x} reads {value:#x} after all ones, expected {mask:#x}")
        await llc.write(offset, 0)
    await fw.wait_idle()
    slverr = await fw.write(RWZ_RCFG_CMD, TARGET_LLC, allow_error=True)
    llc.expect(not slverr, "RWZ_RCFG_CMD answered PSLVERR to a write with OP = 0")
    value = await fw.read(RWZ_RCFG_CMD)
    llc.expect(value == TARGET_LLC & CMD_READBACK_WITH_SLICE, f"RWZ_RCFG_CMD reads {value:#x} after TARGET was "
                                                              "written, expected TARGET to read back")
    await fw.write(RWZ_RCFG_CMD, 0)

    # counted lookups
    await llc.clear_counts()
    begin = bench.cycle
    config = L1Config(p_request=0.2, p_unique=0.4, p_clean_unique=0.3, p_release=0.04, p_access=0.4,
                      lines=lines, capacity=24)
    for l1 in bench.l1:
        l1.config = L1Config(**{k: getattr(config, k) for k in config.__dataclass_fields__})
    await bench.cycles(3000)
    for l1 in bench.l1:
        l1.config.p_request = 0.0
        l1.config.p_release = 0.0
    await bench.drain()
    end = bench.cycle
    counts = await llc.counts()
    lookups = sum(1 for cycle, kind, core, item in bench.events if begin <= cycle <= end and (
        kind == "rsp" and item.rsp_opcode in (RSP_DATA_E, RSP_DATA_S)
        or kind == "relcomp" and item.opcode == REL_WRITE_BACK))
    counted = sum(counts[(kind, bank)] for kind in ("hit", "miss") for bank in (0, 1))
    bench.log.info("lookups of data requests and WriteBacks %d, hits and misses %d", lookups, counted)
    llc.expect(counted == lookups, f"hits and misses add up to {counted}, the model counts {lookups} lookups")
    llc.expect(counts[("hit", 0)] + counts[("hit", 1)] > 0, "no hit was counted")

    # any write clears a counter
    for bank in (0, 1):
        for offset in (RWZ_LLC_HIT, RWZ_LLC_MISS):
            await llc.write(offset + 4 * bank, 0x1234)
            value = await llc.read(offset + 4 * bank)
            llc.expect(value == 0, f"counter {offset + 4 * bank:#05x} reads {value} after a write")
    await llc.finish()
