import cocotb

from common import expect, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, make_line
from env.firmware import (
    ALL_CORES, ERR_COMMAND, IRQ_CMD_DONE, IRQ_COMMAND_REFUSED, OP_MAINT, OP_MOVE, OP_WINDOW, PAGE_SHIFT,
    RWZ_CNT, RWZ_ERR_ADDR_HI, RWZ_ERR_ADDR_LO, RWZ_ERR_INFO, RWZ_IRQ_STATUS, RWZ_MODE, RWZ_SHADOW_DMASK,
    RWZ_STATUS, CommandRefused, command_word,
)


async def expect_refused(bench, firmware, value, what, before_count):
    """OP shows a command refused for its arguments."""
    """Issues one command that the specification refuses and checks the refusal and its log."""
    epoch = (await firmware.read(RWZ_STATUS)) >> 16
    masks = await firmware.active_masks()
    try:
        await firmware.command(value, timeout=4000)
        refused = False
    except CommandRefused:
        refused = True
    expect(refused, f"{what} (RWZ_RCFG_CMD {value:#x}) was not refused")
    count = await firmware.read(RWZ_CNT + 4 * ERR_COMMAND)
    expect(count == before_count + 1, f"refused-command counter {count} after {what}, expected {before_count + 1}")
    status = await firmware.read(RWZ_STATUS)
    expect(status & 1 == 0 and status >> 16 == epoch, f"RWZ_STATUS {status:#x} after {what}: a refused command "
                                                      "must not run or move the epoch")
    expect(status >> 4 & 3 == value & 3, f"RWZ_STATUS.OP {status >> 4 & 3} after {what}, expected the refused "
                                         f"command's OP {value & 3}")
    expect(await firmware.active_masks() == masks, f"active masks changed by {what}")
    return count


@cocotb.test()
@top_test
@watchdog(60000)
async def test_firmware_calls(dut):
    lines = [make_line(bank, 0x120 + index, 0x21) for index in range(4) for bank in (0, 1)]
    bench, firmware = await start_with_firmware(dut, lines=lines)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await bench.wait_done([bench.request(5, REQ_READ_UNIQUE, address) for address in lines])
    for address in lines[::2]:
        bench.l1[5].write(address)

    # MOVE: CMD_DONE raises the interrupt, the masks are live and the shadows equal them
    rises = len(bench.irq_rises)
    await firmware.domain_move(core=5, to=2)
    expect(len(bench.irq_rises) > rises, "CMD_DONE of the MOVE did not raise node_irq")
    await bench.cycles(2)
    expect(not int(dut.node_irq.value), "node_irq still high after CMD_DONE was cleared")
    masks = await firmware.active_masks()
    expect(masks == [ALL_CORES & ~(1 << 5), 0, 1 << 5, 0, 0, 0, 0, 0], f"active masks after MOVE {masks}")
    expect(await firmware.shadow_masks() == masks, "shadow masks differ from the active ones after a MOVE")
    expect(not bench.l1[5].lines, f"core 5 holds {len(bench.l1[5].lines)} lines after its MOVE")
    state = await firmware.status()
    expect((state["busy"], state["op"], state["epoch"]) == (0, OP_MOVE, 1), f"status after MOVE {state}")

    # a MOVE that moves no core completes within 8 cycles and still moves the epoch
    written = await firmware.issue(command_word(OP_MOVE))
    await firmware.wait_command(command_word(OP_MOVE))
    expect(bench.irq_rises[-1] - written <= 8, f"MOVE of no core set CMD_DONE {bench.irq_rises[-1] - written} "
                                               "cycles after the write, expected within 8")
    state = await firmware.status()
    expect((state["busy"], state["op"], state["epoch"]) == (0, OP_MOVE, 2), f"status after an empty MOVE {state}")

    # WINDOW: the named window becomes active
    await firmware.window_set(w=3, base=0x8_4000_0000, limit=0x8_43FF_FFFF, nc=1)
    window = await firmware.active_window(3)
    expect(window == [0x8_4000_0000 >> PAGE_SHIFT, 0x8_43FF_FFFF >> PAGE_SHIFT, 1], f"active window 3 {window}")
    state = await firmware.status()
    expect((state["busy"], state["op"], state["epoch"]) == (0, OP_WINDOW, 3), f"status after WINDOW {state}")

    # MAINT of each scope completes and leaves the epoch alone
    await bench.wait_done([bench.request(1, REQ_READ_SHARED, address) for address in lines])
    await firmware.maint("clean", "core", 1)
    await firmware.maint("clean_inv", "domain", 2)
    page = (lines[0] << 6) >> PAGE_SHIFT << PAGE_SHIFT
    await firmware.maint("clean_inv", "range", base=page, limit=page + 0xFFF)
    state = await firmware.status()
    expect((state["busy"], state["op"], state["epoch"]) == (0, OP_MAINT, 3), f"status after MAINT {state}")

    await firmware.mode(strict=1)
    expect(await firmware.read(RWZ_MODE) == 1, "RWZ_MODE after mode(strict=1)")
    await firmware.mode(strict=0)
    expect(state["error_valid"] == 0 and state["error_address"] == 0, f"an error was captured: {state}")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_firmware_refused_commands(dut):
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    count = 0

    # a core in two domains, then a core in none
    masks = await firmware.shadow_masks()
    await firmware.write(RWZ_SHADOW_DMASK + 4, 1 << 3)
    count = await expect_refused(bench, firmware, command_word(OP_MOVE), "MOVE with core 3 in domains 0 and 1",
                                 count)
    info = await firmware.read(RWZ_ERR_INFO)
    expect(info == 0x71, f"RWZ_ERR_INFO {info:#x} after the first refused command, expected VALID, class 7, "
                         "no other field")
    expect(await firmware.read(RWZ_ERR_ADDR_LO) == 0 and await firmware.read(RWZ_ERR_ADDR_HI) == 0,
           "failing address set for a refused command")
    await firmware.write(RWZ_SHADOW_DMASK + 4, 0)
    await firmware.write(RWZ_SHADOW_DMASK, ALL_CORES & ~(1 << 4))
    count = await expect_refused(bench, firmware, command_word(OP_MOVE), "MOVE with core 4 in no domain", count)
    info = await firmware.read(RWZ_ERR_INFO)
    expect(info == 0x73, f"RWZ_ERR_INFO {info:#x} after a second refused command, expected OVERFLOW as well")
    await firmware.write(RWZ_ERR_INFO, 1)
    expect(await firmware.read(RWZ_ERR_INFO) == 0, "RWZ_ERR_INFO not cleared by writing 1 to VALID")
    for domain, mask in enumerate(masks):
        await firmware.write(RWZ_SHADOW_DMASK + 4 * domain, mask)

    # WINDOW with NC set and base above limit
    await firmware.stage_window(2, 0x4000_2000, 0x4000_1000, 1)
    count = await expect_refused(bench, firmware, command_word(OP_WINDOW, window=2),
                                 "WINDOW with NC and base above limit", count)
    window = await firmware.active_window(2)
    expect(window == [0, 0, 0], f"refused WINDOW changed active window 2 to {window}")

    # MAINT: scope 3, a range with base above limit, a domain above 7
    count = await expect_refused(bench, firmware, command_word(OP_MAINT, maint_op=1, scope=3), "MAINT scope 3",
                                 count)
    value = await firmware.stage_maint("clean_inv", "range", base=0x1_0000_2000, limit=0x1_0000_1000)
    count = await expect_refused(bench, firmware, value, "MAINT range with base above limit", count)
    for domain in (8, 15):
        count = await expect_refused(bench, firmware, command_word(OP_MAINT, maint_op=1, scope=2, arg=domain),
                                     f"MAINT of domain {domain}", count)

    # a command while another runs: PSLVERR, refused and logged
    await firmware.issue(command_word(OP_MAINT, maint_op=1, scope=2, arg=0))
    for value in (command_word(OP_MOVE), command_word(OP_WINDOW, window=1),
                  command_word(OP_MAINT, maint_op=0, scope=1, arg=4)):
        try:
            await firmware.issue(value)
            accepted = True
        except CommandRefused:
            accepted = False
        expect(not accepted, f"RWZ_RCFG_CMD {value:#x} written while busy did not answer PSLVERR")
        count += 1
    status = await firmware.read(RWZ_IRQ_STATUS)
    expect(status & IRQ_COMMAND_REFUSED, f"IRQ_STATUS {status:#x} after commands written while busy")
    status = await firmware.read(RWZ_STATUS)
    expect(status & 1 and status >> 4 & 3 == OP_MAINT, f"RWZ_STATUS {status:#x} after commands refused while "
                                                       "busy, expected BUSY with OP still MAINT")
    await firmware.write(RWZ_IRQ_STATUS, IRQ_COMMAND_REFUSED)
    await firmware.wait_command()
    got = await firmware.read(RWZ_CNT + 4 * ERR_COMMAND)
    expect(got == count, f"refused-command counter {got}, expected {count}")

    # commands that the specification accepts: WINDOW with NC clear and base above limit
    await firmware.stage_window(4, 0x4000_2000, 0x4000_1000, 0)
    await firmware.command(command_word(OP_WINDOW, window=4))
    status = await firmware.read(RWZ_IRQ_STATUS)
    expect(not status & (IRQ_CMD_DONE | IRQ_COMMAND_REFUSED), f"IRQ_STATUS {status:#x} left after clearing")
    await bench.finish()
