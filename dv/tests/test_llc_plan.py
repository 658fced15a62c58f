import cocotb

from common import expect, reads, snoops, top_test, watchdog
from env.bench import _u
from env.channels import (
    REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_NAMES, SNP_INVALID, line_bank,
    make_line,
)
from env.firmware import ERR_MEM_WRITE, IRQ_CMD_DONE, RWZ_IRQ_STATUS
from test_llc_buffers import make_dirty
from test_llc_common import (
    ARRAY_DATA, ARRAY_TAG, LLC_DATA_CORRECTED, LLC_DATA_UNCORRECTED, LLC_TAG_UNCORRECTED, RWZ_LLC_ERR_INFO,
    irq_bit, line_range, start_slice,
)
from test_llc_ecc import expect_capture

PAGE_SHIFT = 12
SWEEP_MIN_CYCLES = 2048
WRITEBACK_SLOTS = 64


def pages(base, limit):
    return base >> PAGE_SHIFT, limit >> PAGE_SHIFT


def check_read(llc, record, lookup, what=""):
    """The request's AR against the model's lookup. An outcome that the model leaves free is not checked."""
    if lookup.ar is True:
        return llc.one_read(record, what)
    if lookup.ar is False:
        return llc.no_read(record, what)
    return True


def snoop_waiting(bench, core):
    return bool(_u(bench.dut.node_core_snp_valid) >> core & 1)


async def command_done(llc):
    return bool(await llc.fw.read(RWZ_IRQ_STATUS) & IRQ_CMD_DONE)


async def model_held_clean(bench, llc, model, core, line):
    lookup = model.request(line)
    record = await llc.held_clean(core, line)
    model.done(lookup)
    model.evict(line)
    check_read(llc, record, lookup, "while filling the slice ")
    return record


# WRITEBACK CROSSING A SWEEP BI
async def crossing_sweep_bi(dut, held):
    """Core 1 holds the line in M. A filter clean-invalidate of its page snoops core 1, whose SNP port is held,
    and core 1 writes the line back while the BI waits, so the release is looked up with the BI active."""
    line = make_line(0, 0x1E0, 0x10)
    bench, llc = await start_slice(dut, [line])
    model = bench.llc_reference()
    owner = bench.l1[1]
    if held:
        await model_held_clean(bench, llc, model, 0, line)
        lookup = model.request(line)
        record = await bench.acquire(1, REQ_READ_UNIQUE, line)
        model.done(lookup)
        check_read(llc, record, lookup)
    else:
        model.set_alloc_dis(True)
        lookup = model.request(line)
        await llc.owned_unheld(1, line, write=False)
        model.done(lookup)
        model.set_alloc_dis(False)
    value = bench.random.getrandbits(512)
    owner.write(line, value)

    owner.snp_block = True
    base, limit = line_range([line])
    command = await llc.fw.stage_maint("clean_inv", "range", base=base, limit=limit)
    written = await llc.fw.issue(command)
    await bench.wait_until(lambda: snoop_waiting(bench, 1), 8000, "the sweep BI's snoop at core 1")
    bi = model.back_invalidation(line)
    release = bench.release(1, line)
    await bench.wait_until(lambda: release.accepted >= 0, 1000, "the WriteBack transfer")
    await bench.cycles(40)
    model.writeback(line, value, active=True)
    owner.snp_block = False
    await bench.wait_done([release], 4000)
    await llc.fw.wait_command(command, 60000)
    model.answer(bi)
    model.done(bi)
    await bench.cycles(bench.latency + 40)

    found = [snoop for snoop in snoops(bench, line, written) if snoop[1] == 1 and snoop[2] == SNP_INVALID]
    expect(found, f"the filter clean-invalidate sent no SnpInvalid of line {line:#x} to core 1")
    memory = bench.mems[0].read_line(line)
    if held:
        llc.no_write(line, written, what="kept by the BI's pinned way but ")
        llc.expect(memory != value, f"memory of line {line:#x} holds the WriteBack before any LLC clean")
    else:
        llc.writes(line, written, 1, what="crossing a BI on a line not held, ")
        expect(memory == value, f"memory of line {line:#x} is not the WriteBack's data")

    lookup = model.request(line)
    record = await bench.acquire(2, REQ_READ_SHARED, line)
    model.done(lookup)
    check_read(llc, record, lookup, "after the crossing ")
    expect(record.data == model.data(line), f"{record} did not get the WriteBack's data")
    await bench.wait_done([bench.release(2, line)])

    base, limit = line_range([line])
    cleaned, done = await llc.clean("clean", base, limit)
    certain, possible = model.maint("clean", *pages(base, limit))
    if certain:
        llc.writes(line, cleaned, 1, done, "by the LLC clean ")
    elif not possible:
        llc.no_write(line, cleaned, done, "clean in the slice but ")
    expect(bench.mems[0].read_line(line) == value, f"memory of line {line:#x} after the LLC clean is not the "
                                                   "WriteBack's data")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_wb_crossing_sweep_bi_hit(dut):
    await crossing_sweep_bi(dut, held=True)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_wb_crossing_sweep_bi_miss(dut):
    await crossing_sweep_bi(dut, held=False)


# CLEANUNIQUE THAT LOST ITS COPY
async def clean_unique_lost(dut, held):
    """Cores 1 and 2 share the line. A filter clean-invalidate clears both bits while core 1's SNP port is held,
    and core 1 then sends CleanUnique, so its lookup finds the bit clear and no owner, and it needs data."""
    line = make_line(1, 0x1E4, 0x10)
    bench, llc = await start_slice(dut, [line])
    model = bench.llc_reference()
    if held:
        await model_held_clean(bench, llc, model, 0, line)
    else:
        await llc.alloc_disable(True)
        model.set_alloc_dis(True)
    # core 1 gets DataE, so core 2's read snoops it as the owner
    for core in (1, 2):
        lookup = model.request(line, owner=core == 2)
        record = await bench.acquire(core, REQ_READ_SHARED, line)
        model.done(lookup)
        if core == 1:
            check_read(llc, record, lookup, "of a line not shared yet ")
    if not held:
        await llc.alloc_disable(False)
        model.set_alloc_dis(False)

    bench.l1[1].snp_block = True
    base, limit = line_range([line])
    command = await llc.fw.stage_maint("clean_inv", "range", base=base, limit=limit)
    await llc.fw.issue(command)
    await bench.wait_until(lambda: snoop_waiting(bench, 1), 8000, "the sweep BI's snoop at core 1")
    bi = model.back_invalidation(line)
    loser = bench.request(1, REQ_CLEAN_UNIQUE, line)
    await bench.cycles(20)
    bench.l1[1].snp_block = False
    await bench.wait_done([loser], 4000)
    await llc.fw.wait_command(command, 60000)
    model.answer(bi)
    model.done(bi)
    lookup = model.request(line)
    model.done(lookup)
    expect(loser.rsp_opcode == RSP_DATA_E, f"{loser} got {RSP_NAMES.get(loser.rsp_opcode)}, expected DataE")
    check_read(llc, loser, lookup, "that lost its copy ")
    expect(loser.data == model.data(line), f"{loser} did not get the line's data")
    await bench.wait_done([bench.release(1, line)])
    model.evict(line)

    lookup = model.request(line)
    record = await bench.acquire(3, REQ_READ_SHARED, line)
    model.done(lookup)
    check_read(llc, record, lookup, "after the CleanUnique with data ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_clean_unique_lost_hit(dut):
    await clean_unique_lost(dut, held=True)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_clean_unique_lost_miss(dut):
    await clean_unique_lost(dut, held=False)


# PINS THAT BLOCK ALLOCATION
async def pinned_set(dut, by_bi):
    """Seven fills with R held pin seven ways of a set, and the eighth way holds a dirty line owned by core 1
    that an owner snoop (or a sweep BI) pins while core 1's SNP port is held. A miss and a WriteBack of other
    lines of the set then find every way pinned."""
    bank, set_index = 0, 0x1D0 + 2 * by_bi
    target = make_line(bank, set_index, 0x10)
    outsider = make_line(bank, set_index, 0x60)
    newcomer = make_line(bank, set_index, 0x50)
    pins = [make_line(bank, set_index, tag) for tag in range(0x40, 0x47)]
    bench, llc = await start_slice(dut, [target, outsider, newcomer] + pins)
    model = bench.llc_reference()
    owner = bench.l1[1]

    await model_held_clean(bench, llc, model, 0, target)
    lookup = model.request(target)
    await bench.acquire(1, REQ_READ_UNIQUE, target)
    model.done(lookup)
    value = bench.random.getrandbits(512)
    owner.write(target, value)
    model.set_alloc_dis(True)
    lookup = model.request(outsider)
    await llc.owned_unheld(2, outsider)
    model.done(lookup)
    model.set_alloc_dis(False)

    fill_lookups = [model.request(line) for line in pins]
    fills = await llc.pin_fills(bank, set_index, range(0x40, 0x47), range(8, 15))
    begin = bench.cycle
    owner.snp_block = True
    if by_bi:
        base, limit = line_range([target])
        command = await llc.fw.stage_maint("clean", "range", base=base, limit=limit)
        await llc.fw.issue(command)
        await bench.wait_until(lambda: snoop_waiting(bench, 1), 8000, "the sweep BI's snoop at core 1")
        pin = model.back_invalidation(target)
        reader = None
    else:
        reader = bench.request(3, REQ_READ_SHARED, target)
        await bench.wait_until(lambda: snoop_waiting(bench, 1), 1000, "the owner snoop at core 1")
        pin = model.request(target, owner=True)
    await bench.cycles(20)

    lookup = model.request(newcomer)
    missing = bench.request(4, REQ_READ_SHARED, newcomer)
    await llc.wait_for(lambda: missing.accepted >= 0 and reads(bench, newcomer, missing.accepted), 1000,
                       "the AR of the miss into the pinned set")
    llc.expect(lookup.allocated is False, "the model allocated into a set with every way pinned")
    written_back = model.writeback(outsider, bench.model.golden(outsider))
    release = bench.release(2, outsider)
    await bench.wait_done([release])
    await bench.cycles(bench.latency + 40)
    llc.expect(written_back.aw is True, "the model kept a WriteBack in a set with every way pinned")
    llc.writes(outsider, release.queued, 1, what="written back into a set with every way pinned, ")
    llc.no_write(target, begin, what="pinned dirty but ")

    owner.snp_block = False
    llc.hold_reads(bank, False)
    waited = fills + [missing] + ([reader] if reader else [])
    await bench.wait_done(waited, 4000)
    if by_bi:
        await llc.fw.wait_command(command, 60000)
    model.answer(pin, data=value, dirty=True)
    for done in fill_lookups + [lookup, pin]:
        model.done(done)
    llc.no_write(target, begin, what="answered dirty into its pinned way but ")
    for record in waited:
        if bench.l1[record.core].holds(record.line):
            await bench.wait_done([bench.release(record.core, record.line)])
    if owner.holds(target):
        await bench.wait_done([bench.release(1, target)])
        model.evict(target)

    # the target first, since the misses below allocate again
    for core, line in ((5, target), (6, outsider), (7, newcomer)):
        lookup = model.request(line)
        record = await bench.acquire(core, REQ_READ_SHARED, line)
        model.done(lookup)
        check_read(llc, record, lookup, "after the pins ended ")
        await bench.wait_done([bench.release(core, line)])
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_owner_pin_blocks_allocation(dut):
    await pinned_set(dut, by_bi=False)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_bi_pin_blocks_allocation(dut):
    await pinned_set(dut, by_bi=True)


# RECENT WAY
@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_recent_way_kept(dut):
    """A full set, then misses of new lines. The way last hit or allocated must survive the next miss."""
    bank, set_index = 1, 0x1C0
    members = [make_line(bank, set_index, 0x10 + way) for way in range(8)]
    newcomers = [make_line(bank, set_index, 0x30 + step) for step in range(6)]
    bench, llc = await start_slice(dut, members + newcomers)
    model = bench.llc_reference()
    for way, line in enumerate(members):
        await model_held_clean(bench, llc, model, way, line)

    async def read(core, line, what):
        lookup = model.request(line)
        record = await bench.acquire(core, REQ_READ_SHARED, line)
        model.done(lookup)
        check_read(llc, record, lookup, what)
        await bench.wait_done([bench.release(core, line)])
        return lookup

    fresh = iter(newcomers)
    for round_index in range(4):
        if round_index % 2 == 0:
            recent = next(line for line in members + newcomers if model.held(line) is True)
            await read(9, recent, "of a line held before the miss ")
            await read(10, next(fresh), "of a new line ")
        else:
            recent = next(fresh)
            await read(10, recent, "of a new line ")
            await read(12, next(fresh), "of the next new line ")
        expect(model.held(recent) is True, f"the model lost line {recent:#x}, the way last hit or allocated")
        await read(11, recent, "that was the way last hit or allocated before a miss ")
    await llc.finish()


# LLC CLEAN COMPLETION
@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_clean_waits_for_writes(dut):
    """An LLC clean over 96 dirty lines of one bank with B held. The writeback buffer fills, so the walk must
    revisit, and CMD_DONE waits for every B. Cores holding lines of the range in M are never snooped."""
    sets = range(0x240, 0x24C)
    dirty = [make_line(0, set_index, 0x100 + way) for set_index in sets for way in range(8)]
    owned = [make_line(1, 0x241 + 2 * index, 0x100 + index) for index in range(4)]
    bench, llc = await start_slice(dut, dirty + owned)
    model = bench.llc_reference()
    await make_dirty(bench, dirty)
    for line in dirty:
        lookup = model.request(line)
        model.done(lookup)
        model.writeback(line, bench.model.golden(line))
    for index, line in enumerate(owned):
        await model_held_clean(bench, llc, model, index, line)
        lookup = model.request(line)
        await bench.acquire(index, REQ_READ_UNIQUE, line)
        model.done(lookup)
        bench.l1[index].write(line)
    await bench.cycles(bench.latency + 40)

    base, limit = line_range(dirty + owned)
    before = await llc.counts()
    llc.hold_write_answers(0, True)
    command = await llc.maint_word("clean", base, limit)
    written = await llc.fw.issue(command)
    await bench.cycles(2 * SWEEP_MIN_CYCLES)
    llc.expect(not await command_done(llc), "CMD_DONE set while B of the clean's writes was held")
    held_writes = [cycle for cycle, bank, line in llc.ports.aw if cycle >= written and bank == 0]
    bench.log.info("%d clean writes and %d without B while B was held", len(held_writes), llc.ports.unanswered(0))
    expect(llc.ports.unanswered(0) <= WRITEBACK_SLOTS,
           f"{llc.ports.unanswered(0)} writes wait for B, more than the {WRITEBACK_SLOTS} writeback slots")
    llc.expect(0 < len(held_writes) < len(dirty),
               f"{len(held_writes)} of {len(dirty)} dirty lines written while B was held")
    llc.hold_write_answers(0, False)
    done = await llc.fw.wait_command(command, 60000)
    certain, possible = model.maint("clean", *pages(base, limit))

    llc.expect(done - written >= SWEEP_MIN_CYCLES, f"the LLC clean took {done - written} cycles, less than a walk "
                                                   f"of {SWEEP_MIN_CYCLES}")
    for line, data in certain:
        llc.writes(line, written, 1, done, "dirty in range, cleaned ")
        expect(bench.mems[line_bank(line)].read_line(line) == data, f"memory of line {line:#x} at CMD_DONE is not "
                                                                    "its last data")
    unwritten = set(dirty + owned) - {line for line, _ in certain + possible}
    for line in unwritten:
        llc.no_write(line, written, done, "clean in the slice, cleaned ")
    sweep = [line for cycle, bank, line in llc.ports.aw if written <= cycle <= done]
    answered = [line for cycle, bank, line in llc.ports.b if written <= cycle <= done]
    llc.expect(len(answered) == len(sweep), f"CMD_DONE at cycle {done} with {len(sweep)} clean writes but only "
                                            f"{len(answered)} B")
    found = [snoop for line in dirty + owned for snoop in snoops(bench, line, written)]
    llc.expect(not found, f"the LLC clean snooped cores: {found[:4]}")
    for index, line in enumerate(owned):
        llc.expect(bench.l1[index].holds(line), f"core {index} lost line {line:#x} in an LLC clean")
    after = await llc.counts()
    for kind in ("hit", "miss", "dirty"):
        for bank in (0, 1):
            llc.expect(after[(kind, bank)] == before[(kind, bank)],
                       f"bank {bank} {kind} count moved from {before[(kind, bank)]} to {after[(kind, bank)]} in an "
                       "LLC clean")

    await bench.cycles(bench.latency + 200)
    late = [(cycle, line) for cycle, bank, line in llc.ports.aw if cycle > done]
    llc.expect(not late, f"writes after CMD_DONE at {done}: {late[:4]}")
    await llc.finish(timeout=60000)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_clean_inv_waits_for_pinned_fill(dut):
    """A fill with R held pins a clean way of the range. A clean has nothing to do there, while a
    clean-invalidate must remove the line, so its CMD_DONE waits for the fill."""
    line = make_line(0, 0x1F0, 0x10)
    bench, llc = await start_slice(dut, [line])
    model = bench.llc_reference()
    base, limit = line_range([line])
    llc.hold_reads(0, True)
    lookup = model.request(line)
    record = bench.request(1, REQ_READ_SHARED, line)
    await bench.wait_until(lambda: record.accepted >= 0 and reads(bench, line, record.accepted), 1000,
                           "the AR of the fill")

    command = await llc.maint_word("clean", base, limit)
    written = await llc.fw.issue(command)
    for _ in range(3 * SWEEP_MIN_CYCLES // 64):
        if await command_done(llc):
            break
        await bench.cycles(64)
    llc.expect(await command_done(llc), "a clean over a pinned clean way did not set CMD_DONE while the fill waited")
    await llc.fw.wait_command(command, 60000)
    certain, possible = model.maint("clean", *pages(base, limit))
    llc.no_write(line, written, what="filling and clean, cleaned ")

    command = await llc.maint_word("clean_inv", base, limit)
    written = await llc.fw.issue(command)
    await bench.cycles(3 * SWEEP_MIN_CYCLES)
    llc.expect(not await command_done(llc), "a clean-invalidate set CMD_DONE while a way of its range was pinned")
    llc.hold_reads(0, False)
    await bench.wait_done([record])
    model.done(lookup)
    done = await llc.fw.wait_command(command, 60000)
    model.maint("clean_inv", *pages(base, limit))
    llc.no_write(line, written, done, "clean, clean-invalidated ")
    await bench.wait_done([bench.release(1, line)])
    model.evict(line)

    lookup = model.request(line)
    again = await bench.acquire(2, REQ_READ_SHARED, line)
    model.done(lookup)
    llc.expect(lookup.ar is True, "the model still holds a clean-invalidated line")
    check_read(llc, again, lookup, "after a clean-invalidate that waited for its fill ")
    await llc.finish()


# ERRORS IN LLC CLEAN WRITES
@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_clean_keeps_stored_error(dut):
    """Dirty lines with a corrected and with an uncorrectable word are cleaned. Memory gets the corrected line,
    or a full line whose other words are intact, and the error stays in the slice for the next read."""
    corrected, uncorrectable = make_line(1, 0x1F4, 0x10), make_line(1, 0x1F6, 0x10)
    bench, llc = await start_slice(dut, [corrected, uncorrectable])
    model = bench.llc_reference()
    await llc.clear_counts()
    for line, bits, word in ((corrected, [21], 2), (uncorrectable, [21, 44], 5)):
        lookup = model.request(line)
        await bench.acquire(0, REQ_READ_UNIQUE, line)
        model.done(lookup)
        value = bench.random.getrandbits(512)
        bench.l1[0].write(line, value)
        await llc.inject(1, ARRAY_DATA, bits, word=word)
        await bench.wait_done([bench.release(0, line)])
        model.writeback(line, value)
        await llc.injection_used()
        wanted = LLC_DATA_UNCORRECTED if len(bits) == 2 else LLC_DATA_CORRECTED
        if wanted == LLC_DATA_UNCORRECTED:
            bench.model.mark_incoherent(line)
        rises_before = len(bench.irq_rises)
        before = await llc.counts()

        base, limit = line_range([line])
        written, done = await llc.clean("clean", base, limit)
        certain, _ = model.maint("clean", *pages(base, limit))
        llc.expect([entry for entry, _ in certain] == [line], f"the model cleans {certain}, expected line {line:#x}")
        llc.writes(line, written, 1, done, "dirty with a data error, cleaned ")
        memory = bench.mems[1].read_line(line).to_bytes(64, "little")
        expected = value.to_bytes(64, "little")
        kept = [index for index in range(8) if index != word or wanted == LLC_DATA_CORRECTED]
        llc.expect(all(memory[8 * index:8 * index + 8] == expected[8 * index:8 * index + 8] for index in kept),
                   f"memory of line {line:#x} after the clean differs in words that were not uncorrectable")
        after = await llc.counts()
        llc.expect(after[wanted] - before[wanted] == 1, f"class {wanted} rose by {after[wanted] - before[wanted]} "
                                                        "on the clean write")
        await expect_capture(llc, wanted, 1, line, "after the clean write", word=word)
        if wanted == LLC_DATA_UNCORRECTED:
            llc.expect(len(bench.irq_rises) > rises_before, "node_irq did not rise for an uncorrectable clean write")
        await llc.write(RWZ_LLC_ERR_INFO, 1)
        await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(wanted))

        # the clean never scrubs, so the next read finds the error again
        if wanted == LLC_DATA_UNCORRECTED:
            llc.expect_error_on(line)
        for core, rise in ((2, 1), (3, 0 if wanted == LLC_DATA_CORRECTED else 1)):
            lookup = model.request(line)
            record = await bench.acquire(core, REQ_READ_SHARED, line)
            model.done(lookup)
            check_read(llc, record, lookup, "after the clean ")
            if wanted == LLC_DATA_CORRECTED:
                expect(not record.err and record.data == value, f"{record} did not get the corrected line")
            else:
                llc.expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
            await bench.wait_done([bench.release(core, line)])
            model.evict(line)
            later = await llc.counts()
            llc.expect(later[wanted] - after[wanted] == rise,
                       f"class {wanted} rose by {later[wanted] - after[wanted]} on read {core - 1} after the clean, "
                       f"expected {rise}")
            after = later
        bench.error_lines.discard(line)
        await llc.write(RWZ_LLC_ERR_INFO, 1)
        await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(wanted))

    base, limit = line_range([uncorrectable])
    written, done = await llc.clean("clean_inv", base, limit)
    llc.no_write(uncorrectable, written, done, "clean after its clean, clean-invalidated ")
    await llc.finish(skip=[uncorrectable])


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_tag_uncorrected_drops_dirty_line(dut):
    """A WriteBack allocates with two tag bits flipped. The next lookup drops the way, so the WriteBack's data
    is lost and the line reads the older memory value."""
    line = make_line(0, 0x1F8, 0x10)
    bench, llc = await start_slice(dut, [line])
    model = bench.llc_reference()
    await llc.clear_counts()
    model.set_alloc_dis(True)
    lookup = model.request(line)
    await llc.owned_unheld(1, line)
    model.done(lookup)
    model.set_alloc_dis(False)
    await llc.inject(0, ARRAY_TAG, [3, 9])
    release = bench.release(1, line)
    await bench.wait_done([release])
    written_back = model.writeback(line, bench.model.golden(line))
    await llc.injection_used()
    await bench.cycles(bench.latency + 40)
    llc.expect(written_back.allocated is True, "the model did not allocate the WriteBack")
    llc.no_write(line, release.queued, what="allocated by its WriteBack but ")
    before = await llc.counts()

    model.tag_error(line)
    bench.model.mark_incoherent(line)
    bench.model.mark_llc_lost(line)
    lookup = model.request(line)
    record = await bench.acquire(2, REQ_READ_SHARED, line)
    model.done(lookup)
    check_read(llc, record, lookup, "after its way was dropped ")
    llc.expect(record.data == model.data(line), f"{record} did not get the older memory value of a dropped line")
    after = await llc.counts()
    llc.expect(after[LLC_TAG_UNCORRECTED] - before[LLC_TAG_UNCORRECTED] == 1,
               f"class 9 rose by {after[LLC_TAG_UNCORRECTED] - before[LLC_TAG_UNCORRECTED]}, expected 1")
    await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(LLC_TAG_UNCORRECTED))
    await llc.finish(skip=[line])


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_write_errors_logged(dut):
    """SLVERR on the B of a dirty victim write and of an LLC clean write, each logged as class 5 with its line."""
    victim, cleaned = make_line(0, 0x1FA, 0x10), make_line(1, 0x1FC, 0x10)
    pins = [make_line(0, 0x1FA, tag) for tag in range(0x40, 0x48)]
    bench, llc = await start_slice(dut, [victim, cleaned] + pins)
    firmware = llc.fw
    await llc.held_dirty(0, victim)
    await llc.held_dirty(2, cleaned)
    await firmware.clear_errors()

    bench.mems[0].write_if.error_lines.add(victim)
    begin = await llc.evict_through_pins(victim, 1)
    llc.writes(victim, begin, 1, what="the dirty victim ")
    await bench.cycles(bench.latency + 40)
    bench.mems[0].write_if.error_lines.discard(victim)
    counters = await firmware.counters()
    state = await firmware.status()
    expect(counters[ERR_MEM_WRITE] == 1, f"class 5 counted {counters[ERR_MEM_WRITE]} after a failed victim write")
    expect(state["error_valid"] and state["error_class"] == ERR_MEM_WRITE and state["error_address"] == victim << 6,
           f"captured class {state['error_class']} address {state['error_address']:#x}, expected class 5 and line "
           f"{victim:#x}")
    await firmware.clear_errors()

    bench.mems[1].write_if.error_lines.add(cleaned)
    base, limit = line_range([cleaned])
    written, done = await llc.clean("clean", base, limit)
    bench.mems[1].write_if.error_lines.discard(cleaned)
    llc.writes(cleaned, written, 1, done, "dirty, cleaned ")
    counters = await firmware.counters()
    state = await firmware.status()
    expect(counters[ERR_MEM_WRITE] == 1, f"class 5 counted {counters[ERR_MEM_WRITE]} after a failed clean write")
    expect(state["error_valid"] and state["error_class"] == ERR_MEM_WRITE and state["error_bank"] == 1
           and state["error_address"] == cleaned << 6,
           f"captured class {state['error_class']} bank {state['error_bank']} address {state['error_address']:#x}, "
           f"expected class 5, bank 1 and line {cleaned:#x}")
    await firmware.clear_errors()
    await llc.finish()
