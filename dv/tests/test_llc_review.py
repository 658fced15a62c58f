import cocotb

from common import expect, reads, top_test, watchdog
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, SRSP_RELEASE_PENDING, make_line
from env.firmware import ERR_MEM_READ
from test_llc_common import (
    ARRAY_DATA, LLC_DATA_CORRECTED, LLC_DATA_UNCORRECTED, line_range, start_slice,
)


def set_lines(bank, set_index, tags):
    return [make_line(bank, set_index, tag) for tag in tags]


# VICTIMS AND SCRUBS
@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_victim_error_under_writeback(dut):
    """Dirty Z carries a corrected data error. Seven fills with R held back pin every other way of the set,
    so a missing WriteBack of X must take Z's way. Memory gets Z corrected and later hits of X return X."""
    bank, set_index = 0, 0x120
    victim, incoming = make_line(bank, set_index, 0x10), make_line(bank, set_index, 0x20)
    pins = set_lines(bank, set_index, range(0x30, 0x37))
    bench, llc = await start_slice(dut, [victim, incoming] + pins)
    await llc.owned_unheld(1, incoming)
    await bench.acquire(0, REQ_READ_UNIQUE, victim)
    value = bench.random.getrandbits(512)
    bench.l1[0].write(victim, value)
    await llc.inject(bank, ARRAY_DATA, [5], word=2)
    await bench.wait_done([bench.release(0, victim)])
    await llc.injection_used()
    before = await llc.counts()

    records = await llc.pin_fills(bank, set_index, range(0x30, 0x37), range(2, 9))
    begin = bench.cycle
    release = bench.release(1, incoming)
    await bench.wait_done([release])
    await bench.cycles(bench.latency + 40)
    llc.hold_reads(bank, False)
    await bench.wait_done(records)
    await bench.cycles(bench.latency + 40)
    llc.writes(victim, begin, 1, what="the dirty victim of the WriteBack ")
    llc.no_write(incoming, begin, what="allocated by its WriteBack but ")
    expect(bench.mems[bank].read_line(victim) in (value, bench.memory_init[victim]),
           f"memory of victim {victim:#x} holds neither its old nor its corrected data")
    llc.expect(bench.mems[bank].read_line(victim) == value, f"memory of victim {victim:#x} is not its corrected data")
    after = await llc.counts()
    llc.expect(after[LLC_DATA_CORRECTED] - before[LLC_DATA_CORRECTED] == 1,
               f"class 10 rose by {after[LLC_DATA_CORRECTED] - before[LLC_DATA_CORRECTED]} on the victim read")
    for core in (9, 10):
        record = await bench.acquire(core, REQ_READ_SHARED, incoming)
        llc.no_read(record, "of the line that took the victim's way ")
        expect(not record.err, f"{record} has the error flag")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_scrub_skipped_by_write(dut):
    """A hit read corrects an error and queues its scrub, and the reader writes the line back at once into
    the same way. Later hits must return the WriteBack's data."""
    lines = [make_line(index & 1, 0x128 + index, 0x10) for index in range(4)]
    bench, llc = await start_slice(dut, lines)
    for index, address in enumerate(lines):
        bank = address & 1
        await bench.acquire(0, REQ_READ_UNIQUE, address)
        bench.l1[0].write(address)
        await llc.inject(bank, ARRAY_DATA, [7 + index], word=index)
        await bench.wait_done([bench.release(0, address)])
        await llc.injection_used()
        reader = bench.l1[1 + index]
        record = bench.request(1 + index, REQ_READ_UNIQUE, address)

        written = []

        def write_back(cycle):
            if record.done >= 0 and not written:
                written.append(cycle)
                reader.write(address)
                bench.release(reader.core, address)

        bench.cycle_hooks.append(write_back)
        await bench.wait_done([record])
        llc.no_read(record, "of a line with a corrected word ")
        await bench.drain()
        bench.cycle_hooks.remove(write_back)
        for core in (8, 9):
            later = await bench.acquire(core + index, REQ_READ_SHARED, address)
            llc.no_read(later, "after the WriteBack into the scrubbed way ")
    counts = await llc.counts()
    llc.expect(counts[LLC_DATA_CORRECTED] >= len(lines), f"class 10 counted {counts[LLC_DATA_CORRECTED]}, "
                                                         f"expected at least {len(lines)}")
    await llc.finish()


# OWNER SNOOPS AND RELEASES
@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_owner_snoops_cross_writebacks(dut):
    """Sixteen ReadShared requests hit held lines of even sets, each owned dirty by another core. Every owner
    writes back while its snoop waits at its SNP port, so it answers RELEASE_PENDING."""
    lines = [make_line(0, 0x140 + 2 * index, 0x60) for index in range(16)]
    bench, llc = await start_slice(dut, lines)
    for core, address in enumerate(lines):
        await llc.held_clean(core, address)
    values = {}
    for core, address in enumerate(lines):
        await bench.acquire(core, REQ_READ_UNIQUE, address)
        values[address] = bench.random.getrandbits(512)
        bench.l1[core].write(address, values[address])
    for l1 in bench.l1:
        l1.snp_block = True
    begin = bench.cycle
    records = [bench.request((core + 1) % 16, REQ_READ_SHARED, address) for core, address in enumerate(lines)]
    await bench.cycles(40)
    for l1 in bench.l1:
        l1.rsp_block = True
    releases = [bench.release(core, address) for core, address in enumerate(lines)]
    await bench.cycles(30)
    for l1 in bench.l1:
        l1.snp_block = False
    await bench.cycles(40)
    for l1 in bench.l1:
        l1.rsp_block = False
    await bench.wait_done(records + releases, 8000)
    for core, address in enumerate(lines):
        kinds = [answer["kind"] for cycle, kind, other, answer in bench.events
                 if kind == "srsp" and other == core and answer["line"] == address and cycle >= begin]
        expect(kinds == [SRSP_RELEASE_PENDING], f"owner core {core} answered {kinds}, expected ReleasePending")
    for record in records:
        expect(record.data == values[record.line], f"{record} did not get the owner's WriteBack data")
        llc.no_read(record, "crossing a WriteBack into its pinned way ")
        llc.no_write(record.line, begin, what="written back into a pinned way but ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_writeback_behind_victim(dut):
    """Z is dirty in the slice and core A holds a newer Z in M. A's WriteBack is held between its beats while
    a miss evicts Z, then B reads Z. Memory gets the old Z and then A's data, and B receives A's data."""
    bank, set_index = 0, 0x160
    victim = make_line(bank, set_index, 0x10)
    pins = set_lines(bank, set_index, range(0x30, 0x38))
    bench, llc = await start_slice(dut, [victim] + pins)
    old = await llc.held_dirty(1, victim)
    llc.no_read(await bench.acquire(2, REQ_READ_UNIQUE, victim), "of a dirty held line ")
    newer = bench.random.getrandbits(512)
    bench.l1[2].write(victim, newer)

    owner = bench.l1[2]
    release = bench.release(2, victim)
    state = {"held": False}

    def hold_second_beat(cycle):
        if not state["held"] and len(owner.rel_queue) == 1 and owner.rel_queue[0][0] is release:
            owner.rel_gap_until = cycle + 100000
            state["held"] = True

    bench.cycle_hooks.append(hold_second_beat)
    await bench.wait_until(lambda: state["held"], 500, "the first beat of A's WriteBack")
    fills = await llc.pin_fills(bank, set_index, range(0x30, 0x37), range(3, 10))
    evicting = bench.request(10, REQ_READ_SHARED, pins[7])
    await llc.wait_for(lambda: llc.ports.writes(victim, release.queued), 1000, "the victim write of Z")
    reader = bench.request(11, REQ_READ_SHARED, victim)
    await bench.wait_until(lambda: any(answer["line"] == victim for cycle, kind, core, answer in bench.events
                                       if kind == "srsp" and core == 2), 1000, "A's answer to B's snoop")
    await bench.cycles(20)
    owner.rel_gap_until = 0
    bench.cycle_hooks.remove(hold_second_beat)
    llc.hold_reads(bank, False)
    await bench.wait_done(fills + [evicting, reader, release], 8000)
    await bench.cycles(bench.latency + 40)
    writes = llc.ports.writes(victim, release.queued)
    llc.expect(len(writes) == 2, f"line {victim:#x} written at {writes}, expected the victim and then A's WriteBack")
    expect(reader.data == newer, f"{reader} did not get A's data")
    expect(bench.mems[bank].read_line(victim) == newer, f"memory of line {victim:#x} is not A's data")
    expect(old != newer, "the two values of Z are equal")
    await llc.finish()


# ERRORS ON FILLS
@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_errored_fill_then_hit(dut):
    address = make_line(1, 0x170, 0x10)
    bench, llc = await start_slice(dut, [address])
    before = await llc.counts()
    memory = bench.mems[1]
    memory.read_if.error_lines.add(address)
    bench.error_lines.add(address)
    record = await bench.acquire(1, REQ_READ_SHARED, address)
    memory.read_if.error_lines.discard(address)
    bench.error_lines.discard(address)
    await bench.wait_done([bench.release(1, address)])
    middle = await llc.counts()
    expect(middle[ERR_MEM_READ] - before[ERR_MEM_READ] == 1, "the failed fill read was not counted as class 4")

    llc.expect_error_on(address)
    record = await bench.acquire(2, REQ_READ_SHARED, address)
    llc.no_read(record, "of a line filled from a failed read ")
    llc.expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
    await bench.wait_done([bench.release(2, address)])
    after = await llc.counts()
    llc.expect(after[LLC_DATA_UNCORRECTED] - middle[LLC_DATA_UNCORRECTED] == 1,
               f"class 11 rose by {after[LLC_DATA_UNCORRECTED] - middle[LLC_DATA_UNCORRECTED]} on the hit")
    bench.error_lines.discard(address)

    base, limit = line_range([address])
    written, done = await llc.clean("clean_inv", base, limit)
    llc.no_write(address, written, done, "clean with a poisoned fill, clean-invalidated, but ")
    record = await bench.acquire(3, REQ_READ_SHARED, address)
    expect(len([c for c in reads(bench, address, record.accepted) if c <= record.done]) == 1,
           f"{record} after the clean-invalidate made no single AR")
    expect(not record.err, f"{record} has the error flag after the line left the slice")
    await llc.finish()


# PINNED SETS
@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_set_all_pinned(dut):
    bank, set_index = 1, 0x180
    pins = set_lines(bank, set_index, range(0x40, 0x48))
    extra = make_line(bank, set_index, 0x50)
    bench, llc = await start_slice(dut, pins + [extra])
    fills = await llc.pin_fills(bank, set_index, range(0x40, 0x48), range(8))
    record = bench.request(8, REQ_READ_SHARED, extra)
    await bench.wait_until(lambda: record.accepted >= 0 and reads(bench, extra, record.accepted), 2000,
                           "the AR of the miss into the pinned set")
    await bench.cycles(20)
    llc.hold_reads(bank, False)
    await bench.wait_done(fills + [record])
    for fill in fills + [record]:
        await bench.wait_done([bench.release(fill.core, fill.line)])
    for index, address in enumerate(pins):
        again = await bench.acquire(9 + index % 7, REQ_READ_SHARED, address)
        llc.no_read(again, "filled while its set was pinned ")
        await bench.wait_done([bench.release(again.core, address)])
    again = await bench.acquire(15, REQ_READ_SHARED, extra)
    llc.one_read(again, "that found every way pinned ")
    await llc.finish()
