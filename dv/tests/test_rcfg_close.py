import cocotb

from common import expect, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import REQ_READ_SHARED, make_line
from rcfg_checks import move_word

MOVING = 5
OFFSETS = range(16)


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
