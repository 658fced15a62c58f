import random

import cocotb

from common import expect, reads, seed, top_test, watchdog
from env.bypass import OKAY, RESP_NAMES
from env.channels import (
    REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, SNP_INVALID, line_bank, line_set, make_line,
)
from test_llc_bypass import line_burst, open_window, window_lines
from test_llc_common import note_bypass_write, start_slice, start_slice_bypass

# snoop offset and RelComp hold of the owner: RelComp first, snoop first, and the two close together
CROSSING_ORDERS = ((150, 0), (0, 120), (3, 3))


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_dirty_victim_write(dut):
    dirty, clean = make_line(0, 0x3C0, 0x10), make_line(1, 0x3C2, 0x10)
    pins = [make_line(line_bank(line), line_set(line), tag) for line in (dirty, clean) for tag in range(0x40, 0x48)]
    bench, llc = await start_slice(dut, [dirty, clean] + pins)
    value = await llc.held_dirty(0, dirty)
    await llc.held_clean(0, clean)
    before = await llc.counts()
    begin = await llc.evict_through_pins(dirty, 1)
    found = llc.ports.writes(dirty, begin)
    llc.expect(len(found) == 1, f"dirty victim {dirty:#x} written at {found}, expected one AW after the allocation")
    llc.expect(bench.mems[0].read_line(dirty) == value, f"memory of dirty victim {dirty:#x} is not its data")
    begin = await llc.evict_through_pins(clean, 2, dirty=False)
    llc.no_write(clean, begin, what="a clean victim ")
    after = await llc.counts()
    for bank, wanted in ((0, 1), (1, 0)):
        rose = after[("dirty", bank)] - before[("dirty", bank)]
        llc.expect(rose == wanted, f"bank {bank} counted {rose} dirty evictions, expected {wanted}")
    for line in (dirty, clean):
        record = await bench.acquire(5, REQ_READ_SHARED, line)
        llc.one_read(record, "after its eviction ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(150000)
async def test_llc_fill_meets_eviction(dut):
    """Seven dirty lines and one invalid way in a set. A miss takes the invalid way with R held back, a second
    miss a few cycles later must evict a dirty line, and a read of that line waits for the B of its write."""
    rounds = []
    for offset in (1, 2, 4):
        set_index = 0x3D0 + 2 * offset
        rounds.append((offset, set_index, [make_line(0, set_index, 0x10 + way) for way in range(7)],
                       make_line(0, set_index, 0x20), make_line(0, set_index, 0x21)))
    lines = [line for _, _, held, first, second in rounds for line in held + [first, second]]
    bench, llc = await start_slice(dut, lines)
    for offset, set_index, held, first, second in rounds:
        for index, line in enumerate(held):
            await llc.held_dirty(index, line)
        llc.hold_reads(0, True)
        llc.hold_write_answers(0, True)
        filling = bench.request(8, REQ_READ_SHARED, first)
        await bench.wait_until(lambda: filling.accepted >= 0, 500, "the first miss")
        await bench.cycles(offset)
        evicting = bench.request(9, REQ_READ_SHARED, second)
        await llc.wait_for(lambda: any(llc.ports.writes(line, filling.accepted) for line in held), 1000,
                           "the write of a dirty victim")
        victims = [line for line in held if llc.ports.writes(line, filling.accepted)]
        waiting = bench.request(10, REQ_READ_SHARED, first)
        readers = [bench.request(11, REQ_READ_SHARED, line) for line in victims]
        await bench.cycles(150)
        answers = [cycle for cycle, _, line in llc.ports.b if line in victims and cycle >= filling.accepted]
        llc.expect(not answers, f"B of the victim write seen at {answers} while B was held")
        llc.hold_write_answers(0, False)
        llc.hold_reads(0, False)
        await bench.wait_done([filling, evicting, waiting] + readers)
        for reader in readers:
            ends = llc.ports.write_ends(reader.line, filling.accepted)
            found = [c for c in reads(bench, reader.line, reader.accepted) if c <= reader.done]
            llc.expect(ends and found and found[0] > ends[0],
                       f"{reader} read memory at {found}, the B of the victim write came at {ends}")
        llc.no_read(waiting, "behind the fill of its line ")
        expect(waiting.rsp_opcode in (RSP_DATA_S, RSP_DATA_E), f"{waiting} got {RSP_NAMES.get(waiting.rsp_opcode)}")
        llc.expect(len(victims) == 1, f"the second miss at offset {offset} evicted {len(victims)} dirty lines")
        for record in [filling, evicting, waiting] + readers:
            await bench.wait_done([bench.release(record.core, record.line)])
        record = await bench.acquire(12, REQ_READ_SHARED, first)
        llc.no_read(record, "filled while another miss evicted in its set ")
    await llc.finish()


async def crossing(bench, llc, line, opcode, snoop_offset, relcomp_hold, held):
    owner, requester = 1, 2
    if held:
        await llc.held_clean(0, line)
        await bench.acquire(owner, REQ_READ_UNIQUE, line)
    else:
        await llc.owned_unheld(owner, line, write=False)
    value = bench.random.getrandbits(512)
    bench.l1[owner].write(line, value)
    owner_l1 = bench.l1[owner]
    owner_l1.snp_block = True
    record = bench.request(requester, opcode, line)
    await bench.cycles(30)
    owner_l1.rsp_block = relcomp_hold > 0
    release = bench.release(owner, line)
    await bench.cycles(snoop_offset)
    owner_l1.snp_block = False
    await bench.cycles(relcomp_hold)
    owner_l1.rsp_block = False
    await bench.wait_done([record, release])
    await bench.cycles(bench.latency + 40)
    expect(record.data == value, f"{record} did not get the owner's WriteBack data")
    writes = llc.ports.writes(line, record.queued)
    found = [c for c in reads(bench, line, record.accepted) if c <= record.done]
    if held:
        llc.expect(not writes and not found, f"{record} crossing a WriteBack on a held line made AR at {found} and "
                                             f"AW at {writes}")
    else:
        ends = llc.ports.write_ends(line, record.queued)
        llc.expect(len(writes) == 1, f"WriteBack crossing {record} on a line not held written at {writes}")
        llc.expect(all(ends and cycle > ends[0] for cycle in found),
                   f"{record} read memory at {found} before the B of the WriteBack at {ends}")
        for core in (owner, requester):
            if bench.l1[core].holds(line):
                await bench.wait_done([bench.release(core, line)])
        again = await bench.acquire(3, REQ_READ_SHARED, line)
        llc.one_read(again, "after a crossing that allocated nothing ")
        await bench.wait_done([bench.release(3, line)])


async def crossing_test(dut, held):
    lines = [make_line(index & 1, 0x3E0 + index, 0x10) for index in range(6)]
    bench, llc = await start_slice(dut, lines, srsp_delay=(0, 0))
    index = 0
    for opcode in (REQ_READ_SHARED, REQ_READ_UNIQUE):
        for snoop_offset, relcomp_hold in CROSSING_ORDERS:
            await crossing(bench, llc, lines[index], opcode, snoop_offset, relcomp_hold, held)
            index += 1
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_wb_crossing_snoop_hit(dut):
    await crossing_test(dut, held=True)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_wb_crossing_snoop_miss(dut):
    await crossing_test(dut, held=False)


async def bi_crossing_round(bench, llc, set_index, victim_held, delay, relcomp_hold):
    """Sixteen lines fill one filter set and eight of them are held by the slice. The lines of one kind are dirty
    with one holder and the others clean with two, so a newcomer's BI takes a dirty line. Every dirty holder then
    writes its line back while its SNP port is held. Returns the number of WriteBacks that crossed their BI."""
    held = [make_line(0, set_index, 0x200 + index) for index in range(8)]
    unheld = [make_line(0, set_index, 0x300 + index) for index in range(8)]
    dirty_lines, clean_lines = (held, unheld) if victim_held else (unheld, held)
    for line in held:
        await llc.held_clean(0, line)
    await llc.alloc_disable(True)
    values = {}
    for core, line in enumerate(dirty_lines):
        await bench.acquire(core, REQ_READ_UNIQUE, line)
        values[line] = bench.random.getrandbits(512)
        bench.l1[core].write(line, values[line])
    for index, line in enumerate(clean_lines):
        await bench.acquire(8 + index, REQ_READ_SHARED, line)
        await bench.acquire(8 + (index + 1) % 8, REQ_READ_SHARED, line)
    await llc.alloc_disable(False)

    owners = [bench.l1[core] for core in range(8)]
    for l1 in owners:
        l1.snp_block = True
    newcomer = bench.request(15, REQ_READ_SHARED, make_line(0, set_index, 0x500))
    await bench.wait_until(lambda: newcomer.accepted >= 0, 500, "the newcomer")
    await bench.cycles(delay)
    for l1 in owners:
        l1.rsp_block = relcomp_hold > 0
    releases = [bench.release(core, line) for core, line in enumerate(dirty_lines)]
    await bench.cycles(20)
    for l1 in owners:
        l1.snp_block = False
    await bench.cycles(relcomp_hold)
    for l1 in owners:
        l1.rsp_block = False
    await bench.wait_done([newcomer] + releases)
    await bench.cycles(bench.latency + 40)

    crossed = 0
    for core, (line, release) in enumerate(zip(dirty_lines, releases)):
        if not [snp for _, snp in bench.snoops_to(core, newcomer.accepted, line) if snp.opcode == SNP_INVALID]:
            continue
        crossed += 1
        if victim_held:
            llc.no_write(line, newcomer.accepted, release.done, "held, its WriteBack crossing its BI, ")
        else:
            llc.writes(line, newcomer.accepted, 1, what="not held, its WriteBack crossing its BI, ")
            llc.expect(bench.mems[0].read_line(line) == values[line],
                       f"memory of line {line:#x} is not the WriteBack that crossed its BI")
        record = await bench.acquire(14, REQ_READ_SHARED, line)
        expect(record.data == values[line], f"{record} did not get the WriteBack that crossed its BI")
        if victim_held:
            llc.no_read(record, "after a WriteBack crossed the BI of its held line ")
        await bench.wait_done([bench.release(14, line)])
    return crossed


async def bi_crossing_test(dut, victim_held):
    rounds = ((0, 0), (0, 120), (6, 3))
    sets = [0x2A0 + 2 * index for index in range(len(rounds))]
    tags = list(range(0x200, 0x208)) + list(range(0x300, 0x308)) + [0x500]
    bench, llc = await start_slice(dut, [make_line(0, set_index, tag) for set_index in sets for tag in tags],
                                   srsp_delay=(0, 0))
    crossed = 0
    for set_index, (delay, relcomp_hold) in zip(sets, rounds):
        crossed += await bi_crossing_round(bench, llc, set_index, victim_held, delay, relcomp_hold)
    llc.expect(crossed, "no WriteBack crossed the BI of its line")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_wb_crossing_bi_hit(dut):
    await bi_crossing_test(dut, victim_held=True)


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_wb_crossing_bi_miss(dut):
    await bi_crossing_test(dut, victim_held=False)


@cocotb.test()
@top_test
@watchdog(150000)
async def test_llc_bi_victim_keeps_its_way(dut):
    """The filter's victim V is held by the slice and the other seven ways of its set are pinned by fills held at
    R. The newcomer whose BI takes V must leave V's way alone, so it allocates nothing, and V still hits after."""
    bank, set_index = 1, 0x1C0
    victim = make_line(bank, set_index, 0x60)
    shared = [make_line(bank, set_index, 0x70 + index) for index in range(8)]
    newcomer = make_line(bank, set_index, 0x50)
    fill_tags = range(0x40, 0x47)
    bench, llc = await start_slice(dut, [victim, newcomer] + shared +
                                   [make_line(bank, set_index, tag) for tag in fill_tags])
    await llc.held_clean(0, victim)
    await bench.acquire(1, REQ_READ_SHARED, victim)
    await llc.alloc_disable(True)
    for index, line in enumerate(shared):
        await bench.acquire(2 + index, REQ_READ_SHARED, line)
        await bench.acquire(10 + index % 4, REQ_READ_SHARED, line)
    await llc.alloc_disable(False)

    fills = await llc.pin_fills(bank, set_index, fill_tags, (0, 14))
    record = bench.request(15, REQ_READ_SHARED, newcomer)
    await bench.wait_until(lambda: record.accepted >= 0 and reads(bench, newcomer, record.accepted), 2000,
                           "the AR of the newcomer")
    await bench.cycles(20)
    llc.hold_reads(bank, False)
    await bench.wait_done(fills + [record])
    await bench.cycles(bench.latency + 40)
    found = [snp for _, snp in bench.snoops_to(1, record.accepted, victim) if snp.opcode == SNP_INVALID]
    expect(found, f"the newcomer's BI did not take line {victim:#x}, the set's only line with one sharer")

    for fill in fills + [record]:
        await bench.wait_done([bench.release(fill.core, fill.line)])
    again = await bench.acquire(14, REQ_READ_SHARED, victim)
    llc.no_read(again, "back-invalidated by a lookup that found every other way pinned ")
    await bench.wait_done([bench.release(14, victim)])
    again = await bench.acquire(13, REQ_READ_SHARED, newcomer)
    llc.one_read(again, "whose first miss found every way pinned or kept by its BI ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(150000)
async def test_llc_bypass_partial_write_meets_eviction(dut):
    """A strobed bypass write of a held line and the eviction of that line, the evicting miss sent at several
    offsets from the burst. Either order must leave the old line with the piece's bytes."""
    targets = window_lines(0x200, 8)[::2]
    pins = [make_line(line_bank(line), line_set(line), tag) for line in targets for tag in range(0x40, 0x48)]
    bench, llc = await start_slice_bypass(dut, targets + pins)
    rng = random.Random(seed() * 71 + 1)
    await open_window(bench)
    for offset, line in zip((0, 2, 5, 12), targets):
        await llc.held_clean(0, line)
        bank, set_index = line_bank(line), line_set(line)
        fills = await llc.pin_fills(bank, set_index, range(0x40, 0x47), range(8, 15))
        burst = line_burst(rng, True, line, full=False)
        task = bench.start_burst(burst)
        await bench.cycles(offset)
        evicting = bench.request(1, REQ_READ_SHARED, make_line(bank, set_index, 0x47))
        await bench.cycles(60)
        llc.hold_reads(bank, False)
        await task
        await bench.wait_done(fills + [evicting])
        expect(burst.resp == OKAY, f"{burst} answered {RESP_NAMES.get(burst.resp)}")
        note_bypass_write(bench, line)
        await bench.cycles(bench.latency + 40)
        for record in fills + [evicting]:
            await bench.wait_done([bench.release(record.core, record.line)])
        read = await bench.run_burst(line_burst(rng, False, line))
        bench.log.info("offset %d: writes of the line at %s, read %s", offset, llc.ports.writes(line, burst.queued),
                       read.resp)
    await llc.finish(image_lines=targets)
