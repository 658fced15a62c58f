import random

import cocotb

from common import expect, open_firmware, seed, start, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import REQ_READ_SHARED, make_line
from env.firmware import (
    ERR_COMMAND, IRQ_CMD_DONE, IRQ_COMMAND_REFUSED, LLC_WAYS, OP_MAINT, REGISTERS, REGISTERS_LLC, RWZ_CNT,
    RWZ_DMASK, RWZ_ECC_INJ_CTRL, RWZ_ERR_INFO, RWZ_ID, RWZ_IRQ_ENABLE, RWZ_IRQ_STATUS, RWZ_LLC_INJ_CTRL,
    RWZ_MAINT_BASE, RWZ_MAINT_LIMIT, RWZ_MODE, RWZ_RCFG_CMD, RWZ_SHADOW_DMASK, RWZ_SHADOW_WIN_BASE,
    RWZ_SHADOW_WIN_CTRL, RWZ_SHADOW_WIN_LIMIT, RWZ_STATUS, STATUS_INIT, command_word, register_name,
)
from env.l1_model import L1Config
from test_random import address_pool

PATTERNS = (0xFFFFFFFF, 0x00000000, 0xA5A5A5A5, 0x5A5A5A5A)
UNMAPPED = (0x018, 0x01C, 0x02C, 0x030, 0x03C, 0x04C, 0x07C, 0x080, 0x0FC, 0x140, 0x1FC, 0x20C, 0x27C, 0x280,
            0x30C, 0x37C, 0x380, 0x400, 0x800, 0xFFC)
# the slice maps 0x080, so its node probes the gaps of the slice's block instead
UNMAPPED_LLC = tuple(offset for offset in UNMAPPED if offset not in REGISTERS_LLC) + (0x0B8, 0x0BC, 0x0D0)
MISALIGNED = (0x001, 0x002, 0x003, 0x00D, 0x052, 0x121, 0x303)
# the injection controls arm an injection, so they are written separately
INJECTION = {RWZ_ECC_INJ_CTRL: 0x3, RWZ_LLC_INJ_CTRL: 0x77}


def plain_rw(registers):
    return [offset for offset, register in registers.items()
            if register.access in ("rw", "shadow", "command") and offset not in INJECTION]


async def node_registers(firmware):
    """The register map of the node, with the slice's registers when RWZ_BUILD.LLC_WAYS is not 0."""
    await firmware.build()
    expect(firmware.llc_ways in (0, LLC_WAYS), f"RWZ_BUILD.LLC_WAYS reads {firmware.llc_ways}, expected 0 or "
                                               f"{LLC_WAYS}")
    return REGISTERS_LLC if firmware.llc_ways else REGISTERS


async def expect_read(firmware, offset, value, what=""):
    data, slverr = await firmware.access(False, offset)
    expect(not slverr, f"read of {register_name(offset)} answered PSLVERR {what}")
    expect(data == value, f"{register_name(offset)} reads {data:#010x}, expected {value:#010x} {what}")


async def snapshot(firmware, offsets):
    return {offset: (await firmware.access(False, offset))[0] for offset in offsets}


@cocotb.test()
@top_test
@watchdog(20000)
async def test_registers_after_reset(dut):
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 40)
    registers = await node_registers(firmware)
    wrong = []
    for offset, register in sorted(registers.items()):
        data, slverr = await firmware.access(False, offset)
        if slverr or data != register.reset:
            wrong.append(f"{register.name} reads {data:#010x}{' with PSLVERR' if slverr else ''}, expected "
                         f"{register.reset:#010x}")
    expect(not wrong, f"{len(wrong)} registers off their reset values: " + "; ".join(wrong))
    expect(not int(dut.node_irq.value), "node_irq high after reset with nothing pending")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_registers_read_write(dut):
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 40)
    registers = await node_registers(firmware)
    expected = {offset: register.reset for offset, register in registers.items()}
    writable = plain_rw(registers)

    # RW and shadow registers keep the written bits of their fields, unlisted bits read zero
    for pattern in PATTERNS:
        for offset in writable:
            register = registers[offset]
            value = pattern & register.mask
            if offset == RWZ_RCFG_CMD:
                value &= ~3        # OP none: nothing starts
            expect(not await firmware.write(offset, value | (pattern & ~register.mask & ~3), allow_error=True),
                   f"write of {pattern:#x} to {register.name} answered PSLVERR")
            expected[offset] = value
        for offset in writable:
            await expect_read(firmware, offset, expected[offset], f"after writing {pattern:#x}")
    status = (await firmware.access(False, RWZ_IRQ_STATUS))[0]
    expect(not status & (IRQ_CMD_DONE | IRQ_COMMAND_REFUSED), f"RWZ_RCFG_CMD with OP none set IRQ_STATUS "
                                                               f"{status:#x}")
    expect(not (await firmware.access(False, RWZ_STATUS))[0] & 1, "RWZ_RCFG_CMD with OP none made BUSY")

    # injection controls: written with no traffic, so the arm is not used
    for offset, fields in INJECTION.items():
        if offset not in registers:
            continue
        await firmware.write(offset, 0xFFFFFFFF)
        await expect_read(firmware, offset, fields, "after writing all ones with no request since")
        await firmware.write(offset, 0)
        await expect_read(firmware, offset, 0)
        expected[offset] = 0

    # read-only registers answer PSLVERR and keep their value
    for offset, register in sorted(registers.items()):
        if register.access != "ro":
            continue
        before = (await firmware.access(False, offset))[0]
        _, slverr = await firmware.access(True, offset, 0x5A5A5A5A)
        expect(slverr, f"write to read-only {register.name} did not answer PSLVERR")
        await expect_read(firmware, offset, before, "after a refused write")

    # W1C and write-clear registers with nothing logged stay zero
    await firmware.write(RWZ_IRQ_STATUS, 0xFFFFFFFF)
    await expect_read(firmware, RWZ_IRQ_STATUS, 0)
    for offset, register in sorted(registers.items()):
        if register.access == "err_info":
            await firmware.write(offset, 0xFFFFFFFF)
            await expect_read(firmware, offset, 0)
    for offset, register in sorted(registers.items()):
        if register.access == "count":
            await firmware.write(offset, 0xFFFFFFFF)
            await expect_read(firmware, offset, 0, "after a write, which clears")

    # interrupt enable drives node_irq: a refused command (class 7) is not enabled at reset
    await firmware.write(RWZ_IRQ_ENABLE, 0)
    await firmware.write(RWZ_RCFG_CMD, command_word(OP_MAINT, scope=3))
    await bench.cycles(20)
    status = (await firmware.access(False, RWZ_IRQ_STATUS))[0]
    expect(status & IRQ_COMMAND_REFUSED, f"MAINT with scope 3 did not set the refused bit, IRQ_STATUS {status:#x}")
    expect(not int(dut.node_irq.value), "node_irq high with every enable clear")
    await firmware.write(RWZ_IRQ_ENABLE, IRQ_COMMAND_REFUSED)
    await bench.cycles(2)
    expect(int(dut.node_irq.value), "node_irq low with the refused bit set and enabled")
    await firmware.write(RWZ_IRQ_STATUS, IRQ_COMMAND_REFUSED)
    await bench.cycles(2)
    expect(not int(dut.node_irq.value), "node_irq still high after the refused bit was cleared")
    await expect_read(firmware, RWZ_CNT + 4 * ERR_COMMAND, 1, "after one refused command")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_registers_pslverr(dut):
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 40)
    watched = [RWZ_MODE, RWZ_IRQ_ENABLE, RWZ_MAINT_BASE, RWZ_MAINT_LIMIT, RWZ_SHADOW_DMASK, RWZ_SHADOW_DMASK + 4,
               RWZ_SHADOW_WIN_BASE, RWZ_SHADOW_WIN_LIMIT, RWZ_SHADOW_WIN_CTRL, RWZ_ECC_INJ_CTRL, RWZ_STATUS]
    before = await snapshot(firmware, watched)

    # unmapped and misaligned addresses: PSLVERR, reads return zero, nothing changes
    unmapped = UNMAPPED_LLC if await firmware.has_llc() else UNMAPPED
    for offset in unmapped + MISALIGNED:
        data, slverr = await firmware.access(False, offset)
        expect(slverr, f"read of {register_name(offset)} did not answer PSLVERR")
        expect(data == 0, f"read of {register_name(offset)} returned {data:#x}, expected zero")
        _, slverr = await firmware.access(True, offset, 0xFFFFFFFF)
        expect(slverr, f"write to {register_name(offset)} did not answer PSLVERR")
    expect(await snapshot(firmware, watched) == before, "a refused access changed a register")

    # strobes other than all ones
    for offset in (RWZ_MODE, RWZ_IRQ_ENABLE, RWZ_MAINT_BASE, RWZ_SHADOW_DMASK + 4, RWZ_SHADOW_WIN_LIMIT):
        for strobe in (0x0, 0x1, 0x7, 0xE, 0x8):
            _, slverr = await firmware.access(True, offset, 0x0F0F0F0F, strobe)
            expect(slverr, f"write to {register_name(offset)} with pstrb {strobe:#x} did not answer PSLVERR")
    expect(await snapshot(firmware, watched) == before, "a write with partial strobes changed a register")
    _, slverr = await firmware.access(True, RWZ_RCFG_CMD, command_word(OP_MAINT, maint_op=1, scope=1, arg=3), 0x7)
    expect(slverr, "RWZ_RCFG_CMD write with pstrb 0x7 did not answer PSLVERR")
    await bench.cycles(4)
    expect(not (await firmware.access(False, RWZ_STATUS))[0] & 1, "a refused RWZ_RCFG_CMD write started a command")

    # shadow writes and a second command while a command runs
    await firmware.issue(command_word(OP_MAINT, maint_op=1, scope=2, arg=0))
    first_status = (await firmware.access(False, RWZ_STATUS))[0]
    expect(first_status & 1, f"RWZ_STATUS {first_status:#x} in the transfer after a MAINT was written, expected "
                             "BUSY")
    for offset in (RWZ_MAINT_BASE, RWZ_MAINT_LIMIT, RWZ_SHADOW_DMASK + 8, RWZ_SHADOW_WIN_BASE + 16,
                   RWZ_SHADOW_WIN_LIMIT + 16, RWZ_SHADOW_WIN_CTRL + 16):
        old = (await firmware.access(False, offset))[0]
        _, slverr = await firmware.access(True, offset, 0x00000123)
        expect(slverr, f"shadow write to {register_name(offset)} while busy did not answer PSLVERR")
        await expect_read(firmware, offset, old, "after a shadow write while busy")
    _, slverr = await firmware.access(True, RWZ_RCFG_CMD, command_word(OP_MAINT, scope=1, arg=2))
    expect(slverr, "command written while busy did not answer PSLVERR")
    # the register block shows an event from the second cycle after it is reported
    await bench.cycles(4)
    status = (await firmware.access(False, RWZ_IRQ_STATUS))[0]
    expect(status & IRQ_COMMAND_REFUSED, f"command while busy did not set the refused bit, IRQ_STATUS {status:#x}")
    info = (await firmware.access(False, RWZ_ERR_INFO))[0]
    expect(info & 1 and info >> 4 & 7 == ERR_COMMAND, f"RWZ_ERR_INFO {info:#x} after a refused command, expected "
                                                      "VALID with class 7")
    await firmware.write(RWZ_IRQ_STATUS, IRQ_COMMAND_REFUSED)
    # OP follows the reconfiguration engine, which may take the command a few cycles after BUSY is set
    expect(first_status >> 4 & 3 in (0, OP_MAINT), f"RWZ_STATUS {first_status:#x} in the transfer after a MAINT "
                                                   "was written, expected OP none (the last taken) or MAINT")
    status = (await firmware.access(False, RWZ_STATUS))[0]
    expect(status & 1 and status >> 4 & 3 == OP_MAINT, f"RWZ_STATUS {status:#x} while the MAINT runs, expected "
                                                       "BUSY with OP MAINT")
    await firmware.wait_command()
    await expect_read(firmware, RWZ_CNT + 4 * ERR_COMMAND, 1, "after one command refused while busy")
    status = (await firmware.access(False, RWZ_STATUS))[0]
    expect(status & 0xFFFF == OP_MAINT << 4, f"RWZ_STATUS {status:#x} after the MAINT, expected idle, OP MAINT")
    expect(status >> 16 == 0, "epoch moved on a MAINT")
    expect(not await firmware.write(RWZ_MAINT_BASE, 0x123, allow_error=True), "shadow write refused after the "
                                                                               "command ended")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_registers_first_cycle_after_reset(dut):
    address = make_line(1, 0x44, 0x44)
    bench, firmware = await start_with_firmware(dut, lines=[address])
    for round_index in range(2):
        # an APB read starts while reset is asserted, then in the first cycle after it; a core request waits
        # from the first cycle after reset
        reader = {}

        def during():
            if round_index == 0:
                reader["task"] = cocotb.start_soon(firmware.access(False, RWZ_STATUS))

        await bench.reset(6, during=during)
        if round_index == 1:
            reader["task"] = cocotb.start_soon(firmware.access(False, RWZ_STATUS))
        record = bench.request(2, REQ_READ_SHARED, address)
        expect(not reader["task"].done(), "APB read finished while reset was asserted")
        data, slverr = await reader["task"]
        done = firmware.last.cycle - bench.reset_release
        expect(not slverr and data == STATUS_INIT, f"RWZ_STATUS read across reset returned {data:#x} PSLVERR "
                                                   f"{slverr}, expected {STATUS_INIT:#x}")
        expect(2 <= done <= 5, f"APB read held over reset completed {done} cycles after rst_n rose, expected once "
                               "the node leaves reset two edges later")

        # during the init walk STATUS reads 3, shadows are locked and a command is refused
        await expect_read(firmware, RWZ_STATUS, STATUS_INIT, "during the init walk")
        _, slverr = await firmware.access(True, RWZ_SHADOW_DMASK + 4, 0x1)
        expect(slverr, "shadow write during the init walk did not answer PSLVERR")
        _, slverr = await firmware.access(True, RWZ_RCFG_CMD, command_word(OP_MAINT, scope=1, arg=1))
        expect(slverr, "command written during the init walk did not answer PSLVERR")
        samples = []
        while bench.cycle - bench.reset_release < INIT_WALK_CYCLES + 20:
            samples.append((bench.cycle - bench.reset_release, (await firmware.access(False, RWZ_STATUS))[0]))
        walk_values = [value for offset, value in samples if offset < INIT_WALK_CYCLES - 4]
        expect(all(value == STATUS_INIT for value in walk_values),
               f"RWZ_STATUS during the init walk read {sorted(set(walk_values))}")
        expect(samples[-1][1] == 0, f"RWZ_STATUS {samples[-1][1]:#x} after the init walk, expected 0")
        await expect_read(firmware, RWZ_CNT + 4 * ERR_COMMAND, 1, "after a command during the init walk")
        await expect_read(firmware, RWZ_SHADOW_DMASK + 4, 0, "after a shadow write during the init walk")
        await bench.wait_done([record], 4000)
        expect(record.accepted - bench.reset_release >= INIT_WALK_CYCLES, f"{record} accepted during the init walk")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_registers_during_traffic(dut):
    rng = random.Random(seed() + 40)
    lines = address_pool(rng, spread=256)
    config = L1Config(p_request=0.3, p_unique=0.4, p_clean_unique=0.4, p_release=0.03, p_access=0.4,
                      snp_ready=0.8, rsp_ready=0.8, srsp_delay=(0, 4), lines=lines, capacity=48)
    bench = await start(dut, lines=lines, config=config)
    firmware = open_firmware(bench)
    for bank, memory in enumerate(bench.mems):
        memory.backpressure(0.2, seed() + bank)
    await bench.cycles(INIT_WALK_CYCLES + 100)
    values = {RWZ_MAINT_BASE: 0, RWZ_MAINT_LIMIT: 0, RWZ_SHADOW_WIN_BASE + 48: 0, RWZ_MODE: 0}
    accepted = len([e for e in bench.events if e[1] == "req"])
    for step in range(300):
        offset = rng.choice(list(values) + [RWZ_ID, RWZ_DMASK, RWZ_STATUS])
        if offset in values and rng.random() < 0.5:
            value = rng.getrandbits(32) & REGISTERS[offset].mask
            if offset == RWZ_MODE:
                value = 0
            await firmware.write(offset, value)
            values[offset] = value
        else:
            data = await firmware.read(offset)
            want = values.get(offset, REGISTERS[offset].reset)
            expect(data == want, f"{register_name(offset)} read {data:#x} under traffic, expected {want:#x}")
    expect(len([e for e in bench.events if e[1] == "req"]) > accepted + 100, "core traffic stalled while APB ran")
    await bench.finish()
