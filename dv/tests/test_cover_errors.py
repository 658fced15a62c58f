import cocotb

from common import expect, line, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_NAMES
from env.firmware import ERR_PROTOCOL

X = line(1, 0x60, 0x710)
ENTRY_TAGS = 8           # the first tracker entries of an idle bank
BANK_TAG_BIT = 0x40      # bank bit above the entry index of a snoop tag


@cocotb.test()
@top_test
@watchdog(40000)
async def test_cover_stray_answer_active_entry(dut):
    """Snoop answers naming an active entry that never snooped their sender are logged, dropped and harmless."""
    bench, firmware = await start_with_firmware(dut, lines=[X])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    for core in (1, 2):
        await bench.acquire(core, REQ_READ_SHARED, X)
    bench.l1[1].snp_block = True
    record = bench.request(3, REQ_READ_UNIQUE, X)
    await bench.cycles(40)
    expect(record.accepted >= 0 and record.done < 0, f"{record} not waiting for core 1's answer")

    before = (await firmware.counters())[ERR_PROTOCOL]
    for entry in range(ENTRY_TAGS):
        bench.l1[9].stray_answer((X & 1) * BANK_TAG_BIT | entry, bench.cycle)
    await bench.cycles(60)
    after = (await firmware.counters())[ERR_PROTOCOL]
    expect(after - before == ENTRY_TAGS, f"protocol error counter went from {before} to {after} for {ENTRY_TAGS} "
                                         "stray answers")
    expect(record.done < 0, f"{record} completed before core 1 answered")

    bench.l1[1].snp_block = False
    await bench.wait_done([record])
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
    await bench.finish()
