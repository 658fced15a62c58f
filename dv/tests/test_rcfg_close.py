import itertools

import cocotb

from common import expect, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.bypass import unpause
from env.channels import REQ_READ_SHARED, make_line
from rcfg_checks import expect_no_lines, move_word

MOVING = 5
HOLDER = 2
OFFSETS = range(16)
HOLD_CYCLES = 3000


@cocotb.test()
@top_test
@watchdog(120000)
async def test_move_request_at_close(dut):
    """An idle moving core sends one request in each cycle around the close of its REQ port.

    The request lands in a different cycle of the close in each MOVE, so one of them reaches ingress
    in the first cycle of the drain, the latest a request can still be taken.
    """
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    for offset in OFFSETS:
        await firmware.stage_move(MOVING, 1 + offset % 2)
        issued = cocotb.start_soon(firmware.issue(move_word()))
        await bench.cycles(offset)
        record = bench.request(MOVING, REQ_READ_SHARED, make_line(offset % 2, 0x2C0 + offset, 0x61))
        await issued
        done = await firmware.wait_command(move_word())
        await bench.wait_done([record])
        expect(record.done >= 0, f"offset {offset}: {record} never completed")
        bench.log.info("offset %d: request accepted at %d, MOVE done at %d", offset, record.accepted, done)
    await bench.finish()


async def held_move(bench, firmware, records, hold_start, release):
    """Writes a MOVE of the moving core while its admitted requests wait on a held side, lets that side go
    HOLD_CYCLES after hold_start and waits for CMD_DONE, which must follow the requests' completion."""
    expect(all(r.accepted >= 0 and r.done < 0 for r in records),
           "moving core's requests not admitted and waiting: " + ", ".join(f"{r} accepted {r.accepted}"
                                                                            for r in records))
    await firmware.stage_move(MOVING, 1)
    expect_no_lines(bench, [MOVING], "MOVE of core 5")
    written = await firmware.issue(move_word())
    bench.log.info("MOVE written at cycle %d", written)
    await bench.cycles(hold_start + HOLD_CYCLES - bench.cycle)
    expect(not any(rise > written for rise in bench.irq_rises),
           "MOVE finished while the moving core's requests still waited")
    released = bench.cycle
    release()
    done = await firmware.wait_command(move_word())
    expect(all(0 <= r.done < done for r in records), f"MOVE done at {done} before the moving core's requests: "
                                                     + ", ".join(f"{r} done {r.done}" for r in records))
    bench.log.info("held side let go at cycle %d, MOVE done at %d", released, done)


@cocotb.test()
@top_test
@watchdog(30000)
async def test_move_drain_behind_held_response(dut):
    """The moving core's ReadShared waits behind another core's ReadShared of the same line, whose response
    that core leaves at its RSP port for 3,000 cycles, and the MOVE is written meanwhile. The MOVE must wait for
    the drain and finish once the response is taken."""
    address = make_line(0, 0x2E0, 0x71)
    bench, firmware = await start_with_firmware(dut, lines=[address])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    holder = bench.l1[HOLDER]
    holder.rsp_block = True
    hold_start = bench.cycle
    first = bench.request(HOLDER, REQ_READ_SHARED, address)
    await bench.cycles(150)
    waiting = bench.request(MOVING, REQ_READ_SHARED, address)
    await bench.cycles(20)
    expect(first.accepted >= 0 and first.done < 0, f"{first} not waiting at its RSP port")

    def release():
        holder.rsp_block = False

    await held_move(bench, firmware, [waiting], hold_start, release)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(30000)
async def test_move_drain_behind_held_memory(dut):
    """The moving core's ReadShared misses wait while both memories hold every channel for 3,000 cycles, and
    the MOVE is written meanwhile. The MOVE must wait for the drain and finish once memory answers."""
    lines = [make_line(index & 1, 0x2F0 + index, 0x72) for index in range(4)]
    bench, firmware = await start_with_firmware(dut, lines=lines)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    channels = [channel for memory in bench.mems for channel in memory.channels()]
    for channel in channels:
        channel.set_pause_generator(itertools.repeat(True))
    hold_start = bench.cycle
    waiting = [bench.request(MOVING, REQ_READ_SHARED, address) for address in lines]
    await bench.cycles(20)

    def release():
        for channel in channels:
            unpause(channel)

    await held_move(bench, firmware, waiting, hold_start, release)
    await bench.finish()
