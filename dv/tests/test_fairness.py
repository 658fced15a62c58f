import cocotb

from common import expect, reads, start, top_test
from env.channels import CORE_MAX_RELS, REQ_READ_SHARED, RSP_DATA_E, RSP_NAMES, make_line

FLUSHERS = (1, 2, 3, 4)
LINES_PER_CORE = 60

# An unloaded miss raises ARVALID within 5 cycles of its REQ transfer, memory answers 80 cycles after AR and
# the two response beats follow, so about 90 cycles. Stage A gives a waiting request a slot at least once every
# three while releases stream, which adds two or three cycles. A request held back behind the whole flush of
# 240 releases, at one lookup per cycle, would take more than 300 cycles, so 120 separates the two.
MISS_BOUND = 120


@cocotb.test()
@top_test
async def test_release_flush_fairness(dut):
    bench = await start(dut)
    bank = 0
    owned = {core: [make_line(bank, 0x40 + (core - 1) * LINES_PER_CORE + index, 0x2A)
                    for index in range(LINES_PER_CORE)] for core in FLUSHERS}
    for first in range(0, LINES_PER_CORE, 16):
        records = [bench.request(core, REQ_READ_SHARED, address) for core in FLUSHERS
                   for address in owned[core][first:first + 16]]
        await bench.wait_done(records, 6000)
    for core in FLUSHERS:
        expect(all(bench.l1[core].state(address) == "E" for address in owned[core]),
               f"core {core} does not hold all its lines clean in E")

    # each flusher keeps its four releases outstanding until its lines are gone
    pending = {core: list(lines) for core, lines in owned.items()}
    releases = []

    def flush(cycle):
        for core in FLUSHERS:
            while pending[core] and len(bench.l1[core].releases) < CORE_MAX_RELS:
                releases.append(bench.release(core, pending[core].pop(0)))

    bench.cycle_hooks.append(flush)
    await bench.wait_until(lambda: sum(r.done >= 0 for r in releases) >= 24, 400, "the flush to reach full rate")

    miss = make_line(bank, 0x3F0, 0x2B)
    record = bench.request(0, REQ_READ_SHARED, miss)
    await bench.wait_done([record], 2000)
    latency = record.done - record.accepted
    completed = sum(r.done >= 0 for r in releases)
    around = sum(abs(r.done - record.accepted) <= 20 for r in releases if r.done >= 0) / 41
    bench.log.info("%s accepted %d, AR %s, done %d, %d of %d releases completed by then, %.2f RelComps per "
                   "cycle within 20 cycles of the miss", record, record.accepted, reads(bench, miss), record.done,
                   completed, len(FLUSHERS) * LINES_PER_CORE, around)
    bench.metric("release_flush_miss_cycles", latency, f"<={MISS_BOUND}")

    await bench.wait_until(lambda: not any(pending.values()) and all(r.done >= 0 for r in releases), 4000,
                           "the flush to finish")
    bench.cycle_hooks.remove(flush)
    flush_end = max(r.done for r in releases)
    expect(record.done < flush_end, f"the flush ended at cycle {flush_end}, before the miss completed at "
                                    f"{record.done}, so the miss never competed with it")
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}")
    expect(latency <= MISS_BOUND, f"{record} took {latency} cycles from acceptance to response during the flush, "
                                  f"bound {MISS_BOUND}")
    await bench.finish()
