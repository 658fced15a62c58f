import cocotb

from common import expect, reads, top_test, watchdog
from env.channels import CORE_MAX_RELS, NUM_CORES, REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank, make_line
from test_llc_common import start_slice

WRITEBACK_SLOTS = 64


async def make_dirty(bench, lines):
    """Fills every line, writes it in its core and writes it back, so the slice keeps each one dirty."""
    batch = NUM_CORES * CORE_MAX_RELS
    for first in range(0, len(lines), batch):
        chunk = lines[first:first + batch]
        records = [bench.request(index % NUM_CORES, REQ_READ_UNIQUE, line) for index, line in enumerate(chunk)]
        await bench.wait_done(records, 8000)
        for record in records:
            bench.l1[record.core].write(record.line)
        await bench.wait_done([bench.release(record.core, record.line) for record in records], 8000)


async def read_all(bench, lines, cores=range(NUM_CORES), timeout=8000):
    records = []
    for index, line in enumerate(lines):
        records.append(bench.request(cores[index % len(cores)], REQ_READ_SHARED, line))
    await bench.wait_done(records, timeout)
    return records


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_writeback_buffer_full(dut):
    """Dirty victims fill the writeback buffer while B is held back. Misses must still be served, with no
    allocation once no slot is free, and every write lands with its data once B flows again."""
    sets = range(0x200, 0x20C)
    dirty = [make_line(0, set_index, 0x100 + way) for set_index in sets for way in range(8)]
    newcomers = [make_line(0, set_index, 0x200 + way) for set_index in sets for way in range(8)]
    bench, llc = await start_slice(dut, dirty + newcomers)
    await make_dirty(bench, dirty)
    await bench.cycles(bench.latency + 40)
    before = await llc.counts()

    llc.hold_write_answers(0, True)
    begin = bench.cycle
    records = []
    for first in range(0, len(newcomers), NUM_CORES):
        records += await read_all(bench, newcomers[first:first + NUM_CORES])
        await bench.wait_done([bench.release(record.core, record.line) for record in records[-NUM_CORES:]])
    await bench.cycles(bench.latency + 40)
    victims = [line for cycle, bank, line in llc.ports.aw if cycle >= begin and line in set(dirty)]
    unanswered = llc.ports.unanswered(0)
    bench.log.info("%d victim writes and %d writes without B while B was held", len(victims), unanswered)
    expect(unanswered <= WRITEBACK_SLOTS, f"{unanswered} writes wait for B, more than the {WRITEBACK_SLOTS} slots")
    llc.expect(victims, "no dirty victim was written while B was held")
    llc.expect(len(victims) < len(newcomers), f"every one of the {len(newcomers)} misses evicted a dirty line "
                                              "although the writeback buffer was full")
    llc.hold_write_answers(0, False)
    await bench.cycles(bench.latency + 200)
    after = await llc.counts()
    llc.expect(after[("dirty", 0)] - before[("dirty", 0)] == len(victims),
               f"dirty evictions counted {after[('dirty', 0)] - before[('dirty', 0)]}, victim writes {len(victims)}")

    # misses that found no slot allocated nothing, so they miss again
    again = await read_all(bench, newcomers)
    missed = sum(1 for record in again if reads(bench, record.line, record.accepted))
    bench.log.info("%d of %d newcomers missed again", missed, len(newcomers))
    await llc.finish(timeout=60000)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_fill_buffer_full(dut):
    """R is held back while 96 misses queue up, then let go, so fills arrive back to back beside hit reads
    of the same sub-arrays. No R beat may be lost, and every fill must be held afterwards."""
    warm = [make_line(bank, 0x300 + 2 * index, 0x10) for index in range(16) for bank in (0, 1)]
    misses = [make_line(bank, 0x300 + 2 * index, 0x20 + step) for index in range(16) for bank in (0, 1)
              for step in range(3)]
    bench, llc = await start_slice(dut, warm + misses)
    for index, line in enumerate(warm):
        await llc.held_clean(index % NUM_CORES, line)
    for bank in (0, 1):
        llc.hold_reads(bank, True)
    records = [bench.request(index % NUM_CORES, REQ_READ_SHARED, line) for index, line in enumerate(misses)]
    await bench.cycles(400)
    hits = [bench.request((index + 5) % NUM_CORES, REQ_READ_SHARED, line) for index, line in enumerate(warm)]
    for bank in (0, 1):
        llc.hold_reads(bank, False)
    await bench.wait_done(records + hits, 10000)
    bench.log.info("R beats %s", bench.port_stats)
    for record in records + hits:
        await bench.wait_done([bench.release(record.core, record.line)])
    for index, line in enumerate(misses):
        record = await bench.acquire((index + 9) % NUM_CORES, REQ_READ_SHARED, line)
        llc.no_read(record, "filled in the burst of R ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_alloc_disabled(dut):
    dirty = [make_line(bank, 0x320 + index, 0x30) for index in range(2) for bank in (0, 1)]
    clean = [make_line(bank, 0x324 + index, 0x30) for index in range(2) for bank in (0, 1)]
    fresh = [make_line(bank, 0x328 + index, 0x30) for index in range(2) for bank in (0, 1)]
    written = [make_line(bank, 0x32C + index, 0x30) for index in range(2) for bank in (0, 1)]
    bench, llc = await start_slice(dut, dirty + clean + fresh + written)
    for index, line in enumerate(dirty):
        await llc.held_dirty(index, line)
    for index, line in enumerate(clean):
        await llc.held_clean(index, line)
    await llc.alloc_disable(True)
    begin = bench.cycle

    for index, line in enumerate(fresh):
        for step in range(2):
            record = await bench.acquire(4 + index, REQ_READ_SHARED, line)
            llc.one_read(record, f"read {step} with allocation disabled ")
            await bench.wait_done([bench.release(record.core, line)])
    for index, line in enumerate(written):
        await bench.acquire(8 + index, REQ_READ_UNIQUE, line)
        bench.l1[8 + index].write(line)
        release = bench.release(8 + index, line)
        await bench.wait_done([release])
        await bench.cycles(bench.latency + 20)
        llc.writes(line, release.queued, 1, what="written back with allocation disabled ")
    for index, line in enumerate(clean):
        record = await bench.acquire(12 + index % 4, REQ_READ_SHARED, line)
        llc.no_read(record, "held before allocation was disabled ")
        await bench.wait_done([bench.release(record.core, line)])
    for index, line in enumerate(dirty):
        await llc.held_dirty(12 + index % 4, line)
        llc.no_write(line, begin, what="held dirty with allocation disabled ")
        llc.expect(bench.mems[line_bank(line)].read_line(line) != bench.model.golden(line),
                   f"memory of line {line:#x} is current before the LLC clean")

    cleaned, done = await llc.clean("clean")
    for line in dirty:
        llc.writes(line, cleaned, 1, done, "dirty with allocation disabled, cleaned ")
        expect(bench.mems[line_bank(line)].read_line(line) == bench.model.golden(line),
               f"memory of line {line:#x} is stale after the LLC clean")

    await llc.alloc_disable(False)
    for index, line in enumerate(fresh):
        record = await bench.acquire(index, REQ_READ_SHARED, line)
        llc.one_read(record, "with allocation enabled again ")
        await bench.wait_done([bench.release(record.core, line)])
        record = await bench.acquire(index + 4, REQ_READ_SHARED, line)
        llc.no_read(record, "allocated once allocation was enabled again ")
    await llc.finish()
