import cocotb

from common import expect, reads, snoops, top_test, watchdog
from env.channels import (
    REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_COMP_E, RSP_DATA_E, RSP_NAMES,
    SNP_INVALID, SNP_SHARED, SRSP_DATA_SHARED, SRSP_NO_COPY, line_bank, make_line,
)
from test_llc_common import line_range, start_slice


def answer_kinds(bench, core, line, since=0):
    return [answer["kind"] for cycle, kind, other, answer in bench.events
            if kind == "srsp" and other == core and answer["line"] == line and cycle >= since]


def count_delta(before, after, kind, bank):
    return after[(kind, bank)] - before[(kind, bank)]


# REQUESTS WITH NO OWNER TO SNOOP
@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_read_no_owner_hit(dut):
    lines = [make_line(bank, 0x40 + index, 0x100) for index in range(4) for bank in (0, 1)]
    skipped = make_line(0, 0x48, 0x100)
    bench, llc = await start_slice(dut, lines + [skipped])
    for address in lines:
        await llc.held_clean(0, address)
    before = await llc.counts()
    for index, address in enumerate(lines):
        opcode = REQ_READ_UNIQUE if index % 2 else REQ_READ_SHARED
        record = await bench.acquire(1 + index, opcode, address)
        llc.no_read(record, "filter miss ")
        llc.expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}")
    after = await llc.counts()
    for bank in (0, 1):
        llc.expect(count_delta(before, after, "hit", bank) == 4,
                   f"bank {bank} counted {count_delta(before, after, 'hit', bank)} hits, expected 4")
        llc.expect(count_delta(before, after, "miss", bank) == 0,
                   f"bank {bank} counted {count_delta(before, after, 'miss', bank)} misses, expected 0")

    # shared holder, not owned
    address = lines[0]
    record = await bench.acquire(9, REQ_READ_SHARED, address)
    await bench.wait_done([bench.release(1, address)])
    record = await bench.acquire(10, REQ_READ_SHARED, address)
    llc.no_read(record, "of a shared line ")

    # owner outside the requester's domain, skipped with strict mode clear
    await llc.held_clean(0, skipped)
    await llc.fw.domain_move(core=15, to=1)
    owner = await bench.acquire(15, REQ_READ_UNIQUE, skipped)
    llc.no_read(owner)
    record = await bench.acquire(2, REQ_READ_SHARED, skipped)
    expect(not snoops(bench, skipped, record.accepted), f"{record} snooped the skipped owner")
    llc.no_read(record, "with its owner skipped ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_read_no_owner_miss(dut):
    lines = [make_line(bank, 0x50 + index, 0x110) for index in range(4) for bank in (0, 1)]
    bench, llc = await start_slice(dut, lines)
    before = await llc.counts()
    for index, address in enumerate(lines):
        opcode = REQ_READ_UNIQUE if index % 2 else REQ_READ_SHARED
        record = await bench.acquire(index, opcode, address)
        expect(len([c for c in reads(bench, address, record.accepted) if c <= record.done]) == 1,
               f"{record} missed the filter and the slice but made no single AR")
        await bench.wait_done([bench.release(index, address)])
    middle = await llc.counts()
    for bank in (0, 1):
        llc.expect(count_delta(before, middle, "miss", bank) == 4,
                   f"bank {bank} counted {count_delta(before, middle, 'miss', bank)} misses, expected 4")
    for index, address in enumerate(lines):
        record = await bench.acquire(8 + index, REQ_READ_SHARED, address)
        llc.no_read(record, "after the fill ")
        llc.no_write(address, 0, what="never dirty but ")
    after = await llc.counts()
    for bank in (0, 1):
        llc.expect(count_delta(middle, after, "hit", bank) == 4,
                   f"bank {bank} counted {count_delta(middle, after, 'hit', bank)} hits after the fills, expected 4")
    await llc.finish()


# REQUESTS THAT SNOOP AN OWNER
@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_read_owner_hit(dut):
    dirty, clean, no_data = (make_line(0, 0x60, 0x120), make_line(1, 0x61, 0x120), make_line(0, 0x62, 0x120))
    bench, llc = await start_slice(dut, [dirty, clean, no_data])
    bench.l1[3].config.evict_e_with_data = 0.0
    for address in (dirty, clean, no_data):
        await llc.held_clean(0, address)
    begin = bench.cycle

    owner = await bench.acquire(1, REQ_READ_UNIQUE, dirty)
    llc.no_read(owner)
    value = bench.random.getrandbits(512)
    bench.l1[1].write(dirty, value)
    record = await bench.acquire(2, REQ_READ_SHARED, dirty)
    expect(answer_kinds(bench, 1, dirty, record.accepted) == [SRSP_DATA_SHARED],
           f"owner answered {answer_kinds(bench, 1, dirty, record.accepted)}, expected DataShared")
    expect(record.data == value, f"{record} did not get the owner's data")
    llc.no_read(record, "with a dirty answer ")
    llc.no_write(dirty, begin, what="kept dirty by the snoop but ")

    await bench.acquire(1, REQ_READ_UNIQUE, clean)
    record = await bench.acquire(2, REQ_READ_SHARED, clean)
    llc.no_read(record, "with a clean answer ")
    llc.no_write(clean, begin, what="answered clean but ")

    await bench.acquire(3, REQ_READ_UNIQUE, no_data)
    record = await bench.acquire(4, REQ_READ_UNIQUE, no_data)
    expect(answer_kinds(bench, 3, no_data, record.accepted) == [SRSP_NO_COPY],
           f"owner answered {answer_kinds(bench, 3, no_data, record.accepted)}, expected NoCopy")
    llc.no_read(record, "with an answer without data ")
    llc.no_write(no_data, begin)

    # the owner snoop marked every one of them dirty
    written, done = await llc.clean()
    for address in (dirty, clean, no_data):
        llc.writes(address, written, 1, done, "by the LLC clean ")
    memory = bench.mems[0].read_line(dirty)
    expect(memory == value, f"memory of line {dirty:#x} after the LLC clean is not the owner's data")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_read_owner_miss(dut):
    dirty, clean, no_data = (make_line(0, 0x68, 0x128), make_line(1, 0x69, 0x128), make_line(0, 0x6A, 0x128))
    bench, llc = await start_slice(dut, [dirty, clean, no_data])
    bench.l1[3].config.evict_e_with_data = 0.0

    await llc.owned_unheld(1, dirty)
    record = await bench.acquire(2, REQ_READ_SHARED, dirty)
    expect(answer_kinds(bench, 1, dirty, record.accepted) == [SRSP_DATA_SHARED],
           f"owner answered {answer_kinds(bench, 1, dirty, record.accepted)}, expected DataShared")
    await bench.cycles(bench.latency + 20)
    llc.writes(dirty, record.accepted, 1, what="answered dirty on an LLC miss ")
    expect(not [c for c in reads(bench, dirty, record.accepted) if c <= record.done], f"{record} read memory")

    await llc.owned_unheld(1, clean, write=False)
    record = await bench.acquire(2, REQ_READ_SHARED, clean)
    llc.no_write(clean, record.accepted, what="answered clean ")
    expect(not [c for c in reads(bench, clean, record.accepted) if c <= record.done], f"{record} read memory")

    await llc.owned_unheld(3, no_data, write=False)
    record = await bench.acquire(4, REQ_READ_UNIQUE, no_data)
    expect(answer_kinds(bench, 3, no_data, record.accepted) == [SRSP_NO_COPY],
           f"owner answered {answer_kinds(bench, 3, no_data, record.accepted)}, expected NoCopy")
    expect(len([c for c in reads(bench, no_data, record.accepted) if c <= record.done]) == 1,
           f"{record} answered without data made no single AR")

    # nothing was allocated, so every line misses again
    for core, address in ((1, dirty), (2, dirty), (1, clean), (2, clean), (4, no_data)):
        await bench.wait_done([bench.release(core, address)])
    for index, address in enumerate((dirty, clean, no_data)):
        record = await bench.acquire(8 + index, REQ_READ_SHARED, address)
        llc.one_read(record, "of a line that an owner snoop did not allocate ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_llc_clean_unique_comp_e(dut):
    address = make_line(1, 0x70, 0x130)
    bench, llc = await start_slice(dut, [address])
    await llc.held_clean(0, address)
    await bench.acquire(1, REQ_READ_SHARED, address)
    await bench.acquire(2, REQ_READ_SHARED, address)
    before = await llc.counts()
    begin = bench.cycle
    record = await bench.acquire(1, REQ_CLEAN_UNIQUE, address)
    expect(record.rsp_opcode == RSP_COMP_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}")
    after = await llc.counts()
    for kind in ("hit", "miss", "dirty"):
        llc.expect(count_delta(before, after, kind, 1) == 0, f"CleanUnique granted CompE changed the {kind} count")
    expect(not reads(bench, address, begin), "CleanUnique granted CompE read memory")
    llc.no_write(address, begin, what="after CompE ")
    bench.l1[1].write(address)
    await llc.finish()


# RELEASES
@cocotb.test()
@top_test
@watchdog(40000)
async def test_llc_writeback_hit(dut):
    address = make_line(0, 0x74, 0x140)
    bench, llc = await start_slice(dut, [address])
    await llc.held_clean(0, address)
    before = await llc.counts()
    value = await llc.held_dirty(1, address)
    after = await llc.counts()
    llc.expect(count_delta(before, after, "hit", 0) == 2,
               f"ReadUnique and WriteBack of a held line counted {count_delta(before, after, 'hit', 0)} hits")
    llc.no_write(address, 0, what="written back into the slice but ")
    llc.expect(bench.mems[0].read_line(address) != value, "memory already holds the data kept in the slice")
    record = await bench.acquire(2, REQ_READ_SHARED, address)
    llc.no_read(record, "after a kept WriteBack ")
    expect(record.data == value, f"{record} did not get the WriteBack's data")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_llc_writeback_miss(dut):
    allocated, refused = make_line(1, 0x78, 0x150), make_line(1, 0x79, 0x150)
    bench, llc = await start_slice(dut, [allocated, refused])
    await llc.owned_unheld(1, allocated)
    release = bench.release(1, allocated)
    await bench.wait_done([release])
    llc.no_write(allocated, release.queued, what="allocated by its WriteBack but ")
    record = await bench.acquire(2, REQ_READ_SHARED, allocated)
    llc.no_read(record, "after an allocating WriteBack ")

    await llc.owned_unheld(3, refused)
    await llc.alloc_disable(True)
    release = bench.release(3, refused)
    await bench.wait_done([release])
    await bench.cycles(bench.latency + 20)
    await llc.alloc_disable(False)
    llc.writes(refused, release.queued, 1, what="written back with allocation disabled ")
    record = await bench.acquire(4, REQ_READ_SHARED, refused)
    llc.one_read(record, "after a WriteBack that allocated nothing ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_llc_evict(dut):
    held, unheld = make_line(0, 0x7C, 0x160), make_line(0, 0x7D, 0x160)
    bench, llc = await start_slice(dut, [held, unheld])
    await llc.held_clean(0, held)
    await bench.acquire(1, REQ_READ_SHARED, held)
    release = bench.release(1, held)
    await bench.wait_done([release])
    record = await bench.acquire(2, REQ_READ_SHARED, held)
    llc.no_read(record, "after an Evict of a held line ")
    llc.no_write(held, 0)

    await llc.owned_unheld(3, unheld, write=False)
    release = bench.release(3, unheld)
    await bench.wait_done([release])
    llc.no_write(unheld, 0, what="evicted ")
    record = await bench.acquire(4, REQ_READ_SHARED, unheld)
    llc.one_read(record, "after an Evict of a line not held ")
    await llc.finish()


# BACK-INVALIDATIONS
async def victim_round(bench, llc, bank, set_index, held_dirty):
    """Sixteen lines in one filter set, eight of them held by the slice, then newcomers that need victims.

    The lines meant to be chosen as victims are dirty with one holder and the others clean with two, since
    the filter's victim has the fewest sharers. Allocation stays disabled while the newcomers miss, so the
    slice's contents change only by the BIs, and each newcomer stays in its core so the next needs a victim. Returns every (victim, held, dirty value, BI start cycle).
    """
    held = [make_line(bank, set_index, 0x200 + index) for index in range(8)]
    unheld = [make_line(bank, set_index, 0x300 + index) for index in range(8)]
    for index in range(8):
        for allocate, address in ((True, held[index]), (False, unheld[index])):
            dirty = allocate == held_dirty
            await llc.alloc_disable(not allocate)
            await bench.acquire(index, REQ_READ_UNIQUE if dirty else REQ_READ_SHARED, address)
            if dirty:
                bench.l1[index].write(address)
            else:
                await bench.acquire(index + 8, REQ_READ_SHARED, address)
    await llc.alloc_disable(True)
    victims = []
    members = set(held + unheld)
    for step in range(8):
        newcomer = make_line(bank, set_index, 0x400 + step)
        record = await bench.acquire(15, REQ_READ_SHARED, newcomer)
        await bench.drain()
        snooped = {snp.line for cycle, kind, core, snp in bench.events
                   if kind == "snp" and cycle >= record.accepted and snp.opcode == SNP_INVALID and snp.line in members}
        for victim in snooped:
            members.discard(victim)
            victims.append((victim, victim in held, record.accepted))
    await llc.alloc_disable(False)
    await bench.cycles(bench.latency + 40)
    return victims, held, unheld


async def victim_test(dut, held_dirty):
    bank, set_index = 0, 0x90
    lines = [make_line(bank, set_index, tag) for tag in list(range(0x200, 0x208)) + list(range(0x300, 0x308))]
    bench, llc = await start_slice(dut, lines)
    victims, held, unheld = await victim_round(bench, llc, bank, set_index, held_dirty)
    expect(victims, "no newcomer made a back-invalidation")
    wanted = 0
    for victim, in_slice, since in victims:
        dirty = in_slice == held_dirty
        if in_slice:
            llc.no_write(victim, since, what="held by the slice and back-invalidated ")
        elif dirty:
            llc.writes(victim, since, 1, what="not held, back-invalidated dirty ")
        wanted += in_slice == held_dirty
    llc.expect(wanted, f"no victim of the wanted kind among {[(hex(v), h) for v, h, _ in victims]}")
    if held_dirty:
        for victim, in_slice, _ in victims:
            if in_slice:
                llc.expect(bench.mems[bank].read_line(victim) != bench.model.golden(victim),
                           f"memory of victim {victim:#x} is current before any LLC clean")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_victim_bi_hit(dut):
    await victim_test(dut, held_dirty=True)


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_victim_bi_miss(dut):
    await victim_test(dut, held_dirty=False)


async def sweep_test(dut, in_slice):
    lines = [make_line(bank, 0xA0 + index, 0x170) for index in range(3) for bank in (0, 1)]
    bench, llc = await start_slice(dut, lines)
    values = {}
    for index, address in enumerate(lines):
        if in_slice:
            await llc.held_clean(0, address)
            await bench.acquire(1 + index, REQ_READ_UNIQUE, address)
            bench.l1[1 + index].write(address)
        else:
            await llc.owned_unheld(1 + index, address)
        values[address] = bench.model.golden(address)
    base, limit = line_range(lines)
    written = await llc.fw.issue(await llc.fw.stage_maint("clean", "range", base=base, limit=limit))
    await llc.fw.wait_command(0, 60000)
    await bench.cycles(bench.latency + 40)
    for address in lines:
        found = [s for s in snoops(bench, address, written) if s[2] == SNP_SHARED]
        expect(found, f"the filter clean sent no SnpShared for line {address:#x}")
        memory = bench.mems[line_bank(address)].read_line(address)
        if in_slice:
            llc.no_write(address, written, what="held by the slice and cleaned by the filter ")
            llc.expect(memory != values[address], f"memory of line {address:#x} is current before the LLC clean")
        else:
            llc.writes(address, written, 1, what="not held and cleaned by the filter ")
            expect(memory == values[address], f"memory of line {address:#x} is stale after the filter clean")
    written, done = await llc.clean("clean", base, limit)
    for address in lines:
        expect(bench.mems[line_bank(address)].read_line(address) == values[address],
               f"memory of line {address:#x} is stale after the LLC clean")
        if in_slice:
            llc.writes(address, written, 1, done, "by the LLC clean ")
        else:
            llc.no_write(address, written, done, "already clean but ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_sweep_bi_hit(dut):
    await sweep_test(dut, in_slice=True)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_sweep_bi_miss(dut):
    await sweep_test(dut, in_slice=False)
