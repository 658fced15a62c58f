import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common import expect, reads, top_test, watchdog
from env.channels import NUM_CORES, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_NAMES, make_line
from env.l1_model import L1Config
from test_llc_buffers import make_dirty
from test_llc_common import start_slice

MISS_AR_CYCLES = 5


async def first_access_after_reset(bench, llc, line, release_holds):
    """Resets the node with its peers and presents a ReadUnique of the line in the first cycle after reset."""
    queued = []

    def during():
        release_holds()
        queued.append(bench.request(0, REQ_READ_UNIQUE, line))

    await bench.reset(6, during=during)
    await FallingEdge(bench.dut.clk)
    await ReadOnly()
    expect(bench.dut.core_node_req_valid.value.to_unsigned() & 1, "the first access was not presented")
    record = queued[0]
    await bench.wait_done([record], 8000)
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
    found = reads(bench, line, record.accepted)
    expect(found and found[0] - record.accepted <= MISS_AR_CYCLES,
           f"{record} after reset made AR at {found}, expected a miss with AR within {MISS_AR_CYCLES} cycles")
    return record


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_reset_mid_fill(dut):
    held = [make_line(bank, 0x340 + index, 0x10) for index in range(4) for bank in (0, 1)]
    misses = [make_line(bank, 0x350 + index, 0x10) for index in range(8) for bank in (0, 1)]
    config = L1Config(p_request=0.1, p_release=0.02, p_access=0.2, lines=held + misses, capacity=8)
    bench, llc = await start_slice(dut, held + misses)
    for index, line in enumerate(held):
        await llc.held_clean(index, line)
    for bank in (0, 1):
        llc.hold_reads(bank, True)
    records = [bench.request(index % NUM_CORES, REQ_READ_SHARED, line) for index, line in enumerate(misses)]
    await bench.wait_until(lambda: all(r.accepted >= 0 and reads(bench, r.line, r.accepted) for r in records), 2000,
                           "the ARs of the fills")
    await bench.cycles(10)

    def let_go():
        for bank in (0, 1):
            llc.hold_reads(bank, False)

    await first_access_after_reset(bench, llc, held[0], let_go)
    for index, line in enumerate(held[1:]):
        record = await bench.acquire(1 + index, REQ_READ_SHARED, line)
        expect(reads(bench, line, record.accepted), f"{record} read after reset made no AR, the slice kept the line")
    for l1 in bench.l1:
        l1.config = L1Config(**{k: getattr(config, k) for k in config.__dataclass_fields__})
    await bench.cycles(3000)
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_reset_mid_victim(dut):
    bank, set_index = 0, 0x360
    dirty = [make_line(bank, set_index, 0x10 + way) for way in range(8)]
    newcomer = make_line(bank, set_index, 0x20)
    bench, llc = await start_slice(dut, dirty + [newcomer])
    await make_dirty(bench, dirty)
    await bench.cycles(bench.latency + 40)
    llc.hold_write_data(bank, True)
    begin = bench.cycle
    bench.request(5, REQ_READ_SHARED, newcomer)
    taken = await llc.wait_for(lambda: [line for cycle, port, line in llc.ports.aw if cycle >= begin and line in dirty],
                               2000, "the AW of the dirty victim")
    victims = [line for cycle, port, line in llc.ports.aw if cycle >= begin and line in dirty]
    await bench.cycles(5)

    def let_go():
        llc.hold_write_data(bank, False)

    record = await first_access_after_reset(bench, llc, victims[0] if taken else dirty[0], let_go)
    llc.expect(not taken or record.data == bench.memory_init[record.line],
               "the victim whose W was never sent reads back other than its value before the reset")
    await llc.finish()
