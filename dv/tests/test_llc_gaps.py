import random

import cocotb

from common import expect, reads, seed, top_test, watchdog
from env.bench import INIT_WALK_CYCLES, _u
from env.bypass import LINE_BYTES, OKAY, RESP_NAMES, SLVERR
from env.channels import NUM_CORES, REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank, line_set, make_line
from env.firmware import ERR_MEM_READ, RWZ_IRQ_STATUS
from test_llc_buffers import make_dirty
from test_llc_bypass import line_burst, open_window, window_lines
from test_llc_common import (
    ALLOC_DIS, LLC_DATA_UNCORRECTED, RWZ_LLC_CTRL, irq_bit, line_range, start_slice, start_slice_bypass,
)
from test_llc_ecc import expect_capture
from test_llc_plan import check_read

WRITEBACK_SLOTS = 64
ALLOC_DIS_DELAY = 2            # REQ transfers this many cycles after the write's access cycle see the new value


def piece_of(burst, line):
    """The line's data and byte strobe from one write burst, as the slice model takes a bypass write piece."""
    data = strobe = 0
    for address, value in burst.written().items():
        if address // LINE_BYTES == line:
            data |= value << (8 * (address % LINE_BYTES))
            strobe |= 1 << (address % LINE_BYTES)
    return data, strobe


def merged(old, data, strobe):
    mask = sum(0xFF << (8 * byte) for byte in range(LINE_BYTES) if strobe >> byte & 1)
    return old & ~mask | data & mask


def read_value(burst):
    """The line as a two-beat full-width read burst returned it."""
    return sum(data << (256 * index) for index, (data, _, _) in enumerate(burst.rdata))


def set_image(bench, line, value):
    bench.image[line] = bytearray(value.to_bytes(LINE_BYTES, "little"))
    bench.image_history.setdefault(line, []).append(value)


class ApbWrites:
    """Access cycles of APB writes to one register, sampled with the bench's other monitors."""

    def __init__(self, bench, offset):
        self.offset = offset
        self.cycles = []
        self.dut = bench.dut
        bench.monitors.append(self)

    def sample(self, cycle):
        dut = self.dut
        if (_u(dut.apb_psel) and _u(dut.apb_penable) and _u(dut.apb_pready) and _u(dut.apb_pwrite)
                and _u(dut.apb_paddr) == self.offset):
            self.cycles.append(cycle)


# WRITEBACK BESIDE AN ACTIVE BYPASS PIECE
@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_wb_miss_beside_bypass_piece(dut):
    """Core 1 holds a window line in M that the slice does not hold. A bypass read piece of the line misses and
    is kept active by holding R, and core 1 writes the line back. The WriteBack must go to memory and allocate
    nothing, and the piece must return the line as it was. A partial write piece whose B is held is tried the
    same way."""
    read_line, written_line = window_lines(0x100, 4)[::2]
    bench, llc = await start_slice_bypass(dut, [written_line, read_line])
    rng = random.Random(seed() * 53 + 1)
    await open_window(bench)
    model = bench.llc_reference()

    for line, write in ((read_line, False), (written_line, True)):
        bank = line_bank(line)
        old = bench.model.golden(line)
        model.set_alloc_dis(True)
        lookup = model.request(line)
        await llc.owned_unheld(1, line, write=False)
        model.done(lookup)
        model.set_alloc_dis(False)
        value = bench.random.getrandbits(512)
        bench.l1[1].write(line, value)

        burst = line_burst(rng, write, line, full=False)
        if write:
            llc.hold_write_answers(bank, True)
            piece = model.bypass_write(line, *piece_of(burst, line))
            task = bench.start_burst(burst)
            await llc.wait_for(lambda: llc.ports.writes(line, burst.queued), 1000,
                               f"the memory write of the bypass piece of line {line:#x}")
        else:
            llc.hold_reads(bank, True)
            piece = model.bypass_read(line)
            task = bench.start_burst(burst)
            await llc.wait_for(lambda: reads(bench, line, burst.queued), 1000,
                               f"the memory read of the bypass piece of line {line:#x}")
            # the memory model takes R data when it falls due, so the WriteBack waits until then
            await bench.cycles(bench.latency + 20)
        llc.expect(piece.hit is False, f"the model holds line {line:#x} for its bypass piece")
        await bench.cycles(1)

        release = bench.release(1, line)
        await bench.wait_until(lambda: release.accepted >= 0, 1000, "the WriteBack transfer")
        await bench.cycles(60)
        found = llc.ports.writes(line, release.queued)
        if write:
            llc.expect(not found, f"the WriteBack of line {line:#x} was written at {found} before the B of the "
                                  "bypass piece's write")
            llc.hold_write_answers(bank, False)
        else:
            llc.hold_reads(bank, False)
        await task
        await bench.wait_done([release], 4000)
        await bench.cycles(bench.latency + 40)
        expect(burst.resp == OKAY, f"{burst} answered {RESP_NAMES.get(burst.resp)}")
        found = llc.ports.writes(line, release.queued)

        # A write piece that missed may count as complete once its write is with the memory master, because
        # the specification does not say when such a piece stops being active, so both outcomes pass there.
        active = not write or bool(found)
        written_back = model.writeback(line, value, active=active)
        model.done(piece)
        if active:
            llc.expect(written_back.aw is True and written_back.allocated is False,
                       f"the model kept the WriteBack of line {line:#x} beside an active bypass piece")
            llc.writes(line, release.queued, 1, what="written back beside an active bypass piece, ")
            expect(bench.mems[bank].read_line(line) == value,
                   f"memory of line {line:#x} is not the WriteBack's data")
        else:
            bench.log.info("the WriteBack of line %#x was kept in the slice after the bypass piece's write", line)
        if write and found:
            ends = llc.ports.write_ends(line, burst.queued)
            llc.expect(ends and found[0] > ends[0],
                       f"the WriteBack of line {line:#x} was written at {found}, the B of the piece came at {ends}")
        if not write:
            expect(read_value(burst) == old, f"{burst} did not return the line as it was before the WriteBack")
        set_image(bench, line, value)

        lookup = model.request(line)
        record = await bench.acquire(2, REQ_READ_SHARED, line)
        model.done(lookup)
        check_read(llc, record, lookup, "after a WriteBack beside a bypass piece ")
        expect(record.data == value, f"{record} did not get the WriteBack's data")
        await bench.wait_done([bench.release(2, line)])
        model.evict(line)
    await llc.finish(image_lines=[written_line, read_line])


# ALLOCATION WITH NO FREE SLOT FOR A DIRTY VICTIM
@cocotb.test()
@top_test
@watchdog(300000)
async def test_llc_miss_no_slot_for_victim(dut):
    """With B held on bank 0, misses into 72 sets of eight dirty lines fill the writeback buffer with victim
    writes, and the misses that find no free slot must allocate nothing. A read miss into a further dirty set
    must then allocate nothing, and a WriteBack into that set either waits for a slot and allocates or is
    looked up without one and goes to memory."""
    bank, full_set = 0, 0x260
    victim_sets = range(0x080, 0x080 + WRITEBACK_SLOTS + 8)
    stored = [make_line(bank, full_set, 0x10 + way) for way in range(8)]
    others = [make_line(bank, set_index, 0x10 + way) for set_index in victim_sets for way in range(8)]
    newcomers = [make_line(bank, set_index, 0x60) for set_index in victim_sets]
    late = make_line(bank, full_set, 0x50)
    reader = make_line(bank, full_set, 0x51)
    bench, llc = await start_slice(dut, stored + others + newcomers + [late, reader])
    model = bench.llc_reference(slot_free=None)

    await make_dirty(bench, stored + others)
    for line in stored + others:
        lookup = model.request(line)
        model.done(lookup)
        model.writeback(line, bench.model.golden(line))
    await llc.owned_unheld(1, late)
    model.set_alloc_dis(True)
    lookup = model.request(late)
    model.done(lookup)
    model.set_alloc_dis(False)
    value = bench.model.golden(late)
    await bench.cycles(bench.latency + 40)

    # victim writes until the buffer is full
    before = await llc.counts()
    llc.hold_write_answers(bank, True)
    begin = bench.cycle
    misses = []
    for first in range(0, len(newcomers), NUM_CORES):
        chunk = newcomers[first:first + NUM_CORES]
        misses += [bench.request(index, REQ_READ_SHARED, line) for index, line in enumerate(chunk)]
        await bench.wait_done(misses, 4000)
    await bench.cycles(100)
    written = {line for cycle, _, line in llc.ports.aw if cycle >= begin and line in set(others)}
    evicting = {line_set(line) for line in written}
    unanswered = llc.ports.unanswered(bank)
    bench.log.info("%d victim writes for %d misses, %d writes wait for B", len(written), len(newcomers),
                   unanswered)
    full = unanswered == WRITEBACK_SLOTS
    refused = sorted(record.accepted for record in misses if line_set(record.line) not in evicting)
    llc.expect(full, f"{unanswered} writes wait for B after {len(newcomers)} misses that need dirty victims, "
                     f"expected all {WRITEBACK_SLOTS} slots in use because such a miss allocates while a slot is "
                     f"free; the misses accepted at {refused} wrote no victim")
    llc.expect(all(len([line for line in written if line_set(line) == line_set(newcomer)]) <= 1
                   for newcomer in newcomers), "a miss wrote more than one dirty victim")
    for line in newcomers:
        model.done(model.request(line))

    # read and WriteBack into a dirty set with no slot free
    lookup = model.request(reader, slot_free=not full)
    record = await bench.acquire(2, REQ_READ_SHARED, reader)
    model.done(lookup)
    check_read(llc, record, lookup, "with no slot free for a dirty victim ")
    release = bench.release(1, late)
    await bench.cycles(200)
    early = llc.ports.writes(late, release.queued)
    bench.log.info("WriteBack of line %#x: %s while no slot was free", late,
                   f"written at {early}" if early else "not written")
    if full:
        for line in stored:
            llc.no_write(line, begin, what="dirty in a set whose misses found no free slot, ")

    llc.hold_write_answers(bank, False)
    await bench.wait_done([release], 4000)
    await bench.cycles(bench.latency + 200)
    found = llc.ports.writes(late, release.queued)
    kept = not found
    # with every slot in use the WriteBack may also wait for one and then allocate
    written_back = model.writeback(late, value, slot_free=None if full else True)
    stored_written = [line for line in stored if llc.ports.writes(line, begin)]
    if kept:
        llc.expect(written_back.aw is not True, f"the WriteBack of line {late:#x} was kept in the slice, expected a "
                                                "memory write")
        llc.expect(1 <= len(stored_written) <= 1 + (not full),
                   f"the WriteBack kept in the slice evicted {stored_written}, expected one dirty line of its set")
    else:
        llc.expect(written_back.aw is not False, f"the WriteBack of line {late:#x} was written to memory at {found} "
                                                 "although a slot was free for its dirty victim")
        expect(bench.mems[bank].read_line(late) == value, f"memory of line {late:#x} is not its WriteBack's data")
        llc.expect(len(stored_written) <= (not full), f"dirty lines {stored_written} of the set of a WriteBack that "
                                                      "went to memory were written")
    after = await llc.counts()
    wanted = len(written) + len(stored_written)
    llc.expect(after[("dirty", bank)] - before[("dirty", bank)] == wanted,
               f"dirty evictions counted {after[('dirty', bank)] - before[('dirty', bank)]}, victim writes {wanted}")
    await bench.wait_done([bench.release(2, reader)])
    model.evict(reader)

    # misses that found no slot allocated nothing
    for first in range(0, len(newcomers), NUM_CORES):
        for index, line in enumerate(newcomers[first:first + NUM_CORES]):
            await bench.wait_done([bench.release(index, line)])
    for line in [newcomer for newcomer in newcomers if line_set(newcomer) not in evicting]:
        record = await bench.acquire(5, REQ_READ_SHARED, line)
        llc.one_read(record, "after a miss that wrote no dirty victim ")
        await bench.wait_done([bench.release(5, line)])
    for line in (reader, late):
        lookup = model.request(line, slot_free=True)
        record = await bench.acquire(5, REQ_READ_SHARED, line)
        model.done(lookup)
        check_read(llc, record, lookup, "after the slots freed ")
        await bench.wait_done([bench.release(5, line)])
        model.evict(line)
    await llc.finish(timeout=60000)


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_victims_take_last_writeback_slots(dut):
    """WriteBacks with allocation disabled hold 62 of bank 0's 64 writeback slots while B is held. Read misses
    into three sets of eight dirty lines follow one after another: the first two must each write a dirty victim
    and allocate, and the third finds no free slot and allocates nothing."""
    bank = 0
    dirty_sets = (0x2C0, 0x2C1, 0x2C2)
    reserved = 2
    stored = [make_line(bank, set_index, 0x10 + way) for set_index in dirty_sets for way in range(8)]
    newcomers = [make_line(bank, set_index, 0x60) for set_index in dirty_sets]
    written_back = [make_line(bank, 0x100 + index, 0x70) for index in range(WRITEBACK_SLOTS - reserved)]
    bench, llc = await start_slice(dut, stored + newcomers + written_back)
    await make_dirty(bench, stored)
    await bench.cycles(bench.latency + 40)

    # WriteBacks to memory until 62 writes wait for B
    await llc.alloc_disable(True)
    records = [bench.request(index % NUM_CORES, REQ_READ_UNIQUE, line) for index, line in enumerate(written_back)]
    await bench.wait_done(records, 4000)
    for record in records:
        bench.l1[record.core].write(record.line)
    llc.hold_write_answers(bank, True)
    releases = [bench.release(record.core, record.line) for record in records]
    await llc.wait_for(lambda: llc.ports.unanswered(bank) == len(written_back), 2000,
                       f"{len(written_back)} WriteBacks to wait for B")
    await bench.cycles(20)
    llc.expect(llc.ports.unanswered(bank) == len(written_back),
               f"{llc.ports.unanswered(bank)} writes wait for B, expected the {len(written_back)} WriteBacks")
    await llc.alloc_disable(False)
    before = await llc.counts()

    # one miss after another into the dirty sets
    for index, (set_index, newcomer) in enumerate(zip(dirty_sets, newcomers)):
        begin = bench.cycle
        await bench.acquire(index, REQ_READ_SHARED, newcomer)
        await bench.cycles(40)
        victims = [line for line in stored if line_set(line) == set_index and llc.ports.writes(line, begin)]
        open_writes = llc.ports.unanswered(bank)
        slot_free = index < reserved
        in_use = len(written_back) + min(index, reserved)
        wanted = len(written_back) + min(index + 1, reserved)
        what = f"miss {index + 1} into a dirty set with {WRITEBACK_SLOTS - in_use} slots free before it: "
        llc.expect(len(victims) == slot_free, f"{what}victims {victims} of set {set_index:#x} were written, "
                                              f"expected {int(slot_free)}")
        llc.expect(open_writes == wanted, f"{what}{open_writes} writes wait for B, expected {wanted}")
    after = await llc.counts()
    evicted = after[("dirty", bank)] - before[("dirty", bank)]
    llc.expect(evicted == reserved, f"dirty evictions counted {evicted}, expected {reserved}")

    # the first two misses allocated and the third did not
    llc.hold_write_answers(bank, False)
    await bench.wait_done(releases, 4000)
    for index, newcomer in enumerate(newcomers):
        await bench.wait_done([bench.release(index, newcomer)])
        record = await bench.acquire(8, REQ_READ_SHARED, newcomer)
        if index < reserved:
            llc.no_read(record, "after a miss that had a free slot for its dirty victim ")
        else:
            llc.one_read(record, "after a miss that found no free slot ")
        await bench.wait_done([bench.release(8, newcomer)])
    await llc.finish(timeout=60000)


# BYPASS ACCESS AND WRITEBACK OF ONE LINE
async def meet(bench, llc, rng, line, write, held, offset):
    """Core 1 writes the line back while a bypass piece of it arrives, the burst sent offset cycles after the
    release (before it when negative). Returns the final value and which allowed outcome was seen."""
    if held:
        await llc.held_clean(0, line)
        await bench.acquire(1, REQ_READ_UNIQUE, line)
    else:
        await llc.owned_unheld(1, line, write=False)
    old = bench.model.golden(line)
    value = bench.random.getrandbits(512)
    bench.l1[1].write(line, value)
    burst = line_burst(rng, write, line, full=not write)
    if write:
        # the final value is free, so the reference model cannot check the line from here on
        bench.model.mark_incoherent(line)

    release = None
    if offset < 0:
        task = cocotb.start_soon(bench.run_burst(burst, check=False))
        await bench.cycles(-offset)
        release = bench.release(1, line)
    else:
        release = bench.release(1, line)
        await bench.cycles(offset)
        task = cocotb.start_soon(bench.run_burst(burst, check=False))
    await task
    await bench.wait_done([release], 4000)
    await bench.cycles(bench.latency + 40)

    expect(burst.resp == OKAY, f"{burst} answered {RESP_NAMES.get(burst.resp)}")
    if write:
        data, strobe = piece_of(burst, line)
        allowed = {value: "piece first", merged(value, data, strobe): "WriteBack first"}
    else:
        allowed = {old: "piece first", value: "WriteBack first"}
        seen = read_value(burst)
        llc.expect(seen in allowed, f"{burst} at offset {offset} returned a line that is neither the old line nor "
                                    "the WriteBack's")
    check = line_burst(rng, False, line)
    await bench.run_burst(check, check=False)
    final = read_value(check)
    if write:
        llc.expect(final in allowed, f"line {line:#x} at offset {offset} ends neither as the WriteBack nor as the "
                                     "WriteBack with the piece's bytes")
        outcome = allowed.get(final, "neither")
    else:
        llc.expect(final == value, f"line {line:#x} at offset {offset} does not end as the WriteBack")
        outcome = allowed.get(seen, "neither")
    record = await bench.acquire(2, REQ_READ_SHARED, line)
    llc.expect(record.data == final, f"{record} and a bypass read disagree on line {line:#x} at offset {offset}")
    await bench.wait_done([bench.release(2, line)])
    set_image(bench, line, final)
    return final, outcome


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_bypass_meets_writeback(dut):
    """Bypass writes and reads of a window line that core 1 writes back at the same time, held and not held by
    the slice, at several offsets. Each must end in an order that the specification allows, and the line's
    final value must be the same for a core, the bypass port and memory after an LLC clean."""
    offsets = (-24, -12, -4, 0, 4, 12)
    rounds = [(write, held, offset) for write in (True, False) for held in (True, False) for offset in offsets]
    lines = window_lines(0x140, 2 * len(rounds))[::2]
    bench, llc = await start_slice_bypass(dut, lines)
    rng = random.Random(seed() * 53 + 3)
    await open_window(bench)
    finals = {}
    seen = {}
    for line, (write, held, offset) in zip(lines, rounds):
        finals[line], outcome = await meet(bench, llc, rng, line, write, held, offset)
        key = ("write" if write else "read", "hit" if held else "miss")
        seen.setdefault(key, []).append((offset, outcome))
    for key, outcomes in seen.items():
        bench.log.info("%s %s: %s", *key, outcomes)

    base, limit = line_range(lines)
    await llc.clean("clean", base, limit)
    for line, final in finals.items():
        expect(bench.mems[line_bank(line)].read_line(line) == final,
               f"memory of line {line:#x} after the LLC clean is not the value the ports saw")
    incoherent = [line for line, (write, _, _) in zip(lines, rounds) if write]
    await llc.finish(skip=incoherent, image_lines=lines)


# BYPASS READ OF A LINE FILLED FROM A FAILED READ
@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_errored_fill_then_bypass_read(dut):
    """A core's read miss fills a window line from an R with SLVERR. Each later bypass read of the line hits and
    must get SLVERR on every beat and count class 11, until a clean-invalidate removes the line."""
    line = window_lines(0x180, 1)[0]
    bank = line_bank(line)
    bench, llc = await start_slice_bypass(dut, [line])
    rng = random.Random(seed() * 53 + 5)
    await open_window(bench)
    model = bench.llc_reference()
    await llc.clear_counts()
    before = await llc.counts()

    memory = bench.mems[bank]
    memory.read_if.error_lines.add(line)
    bench.error_lines.add(line)
    lookup = model.request(line)
    record = await bench.acquire(1, REQ_READ_SHARED, line)
    model.fill_error(lookup)
    model.done(lookup)
    memory.read_if.error_lines.discard(line)
    bench.error_lines.discard(line)
    await bench.wait_done([bench.release(1, line)])
    model.evict(line)
    counts = await llc.counts()
    expect(counts[ERR_MEM_READ] - before[ERR_MEM_READ] == 1, "the failed fill read was not counted as class 4")
    llc.expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")

    for repeat in range(2):
        lookup = model.bypass_read(line)
        llc.expect(lookup.hit is True and lookup.err, "the model does not flag a hit of a line filled from a failed "
                                                      "read")
        burst = line_burst(rng, False, line)
        burst.expect_resp = SLVERR
        await bench.run_burst(burst)
        resps = [resp for _, resp, _ in burst.rdata]
        llc.expect(resps == [SLVERR] * burst.length, f"{burst} answered {resps}, expected SLVERR on every beat")
        found = [cycle for cycle in reads(bench, line, burst.queued) if cycle <= burst.done]
        llc.expect(not found, f"{burst} made AR at {found}, expected a hit")
        later = await llc.counts()
        rose = later[LLC_DATA_UNCORRECTED] - counts[LLC_DATA_UNCORRECTED]
        llc.expect(rose == 1, f"class 11 rose by {rose} on bypass read {repeat}, expected 1")
        counts = later
        await expect_capture(llc, LLC_DATA_UNCORRECTED, bank, line, f"after bypass read {repeat}", word=0)
        await llc.clear_counts()
        counts = await llc.counts()

    base, limit = line_range([line])
    written, done = await llc.clean("clean_inv", base, limit)
    model.maint("clean_inv", base >> 12, limit >> 12)
    llc.no_write(line, written, done, "clean with a failed fill, clean-invalidated, but ")
    lookup = model.bypass_read(line)
    burst = line_burst(rng, False, line)
    await bench.run_burst(burst)
    found = [cycle for cycle in reads(bench, line, burst.queued) if cycle <= burst.done]
    llc.expect(lookup.ar is True and len(found) == 1, f"{burst} after the clean-invalidate made ARs at {found}")
    await llc.fw.write(RWZ_IRQ_STATUS, irq_bit(LLC_DATA_UNCORRECTED))
    await llc.finish()


# WHEN ALLOC_DIS APPLIES
async def alloc_switch(bench, llc, model, lines, disable):
    """One miss per core, one REQ transfer a cycle, with the write of ALLOC_DIS in the middle of the stream.
    Returns the write's access cycle and the misses."""
    watch = ApbWrites(bench, RWZ_LLC_CTRL)
    records = []
    writer = None
    for index, line in enumerate(lines):
        if index == len(lines) // 2 - 2:
            writer = cocotb.start_soon(llc.write(RWZ_LLC_CTRL, ALLOC_DIS if disable else 0))
        records.append(bench.request(index % NUM_CORES, REQ_READ_SHARED, line))
        await bench.cycles(1)
    await writer
    await bench.wait_done(records)
    bench.monitors.remove(watch)
    expect(len(watch.cycles) == 1, f"APB writes of RWZ_LLC_CTRL seen at {watch.cycles}, expected one")
    access = watch.cycles[0]

    for record in sorted(records, key=lambda r: r.accepted):
        late = record.accepted - access >= ALLOC_DIS_DELAY
        model.set_alloc_dis(disable if late else None)
        lookup = model.request(record.line)
        model.done(lookup)
        record.lookup = lookup
    model.set_alloc_dis(disable)
    for record in records:
        await bench.wait_done([bench.release(record.core, record.line)])
        model.evict(record.line)
    return access, records


@cocotb.test()
@top_test
@watchdog(80000)
async def test_llc_alloc_dis_timing(dut):
    """Misses from all 16 cores, one REQ transfer a cycle, while ALLOC_DIS is set and later cleared. A miss whose
    REQ transfer comes two or more cycles after the write's access cycle must follow the new value, and an
    earlier one may follow either. A second read of each line shows whether it was allocated."""
    lines = {disable: [make_line(index & 1, 0x300 + 2 * index + disable, 0x70) for index in range(NUM_CORES)]
             for disable in (True, False)}
    bench, llc = await start_slice(dut, lines[True] + lines[False])
    model = bench.llc_reference()
    await bench.wait_until(lambda: bench.cycle - bench.reset_release > INIT_WALK_CYCLES + 8,
                           4 * INIT_WALK_CYCLES, "the end of the init walk")
    for disable in (True, False):
        access, records = await alloc_switch(bench, llc, model, lines[disable], disable)
        offsets = sorted(record.accepted - access for record in records)
        bench.log.info("ALLOC_DIS=%d written at cycle %d, REQ transfers at offsets %s", disable, access, offsets)
        llc.expect(min(offsets) < ALLOC_DIS_DELAY <= max(offsets),
                   f"REQ transfers at offsets {offsets} from the write do not span the second cycle after it")
        for index, record in enumerate(records):
            offset = record.accepted - access
            if offset >= ALLOC_DIS_DELAY:
                wanted = not disable
                llc.expect(record.lookup.allocated is wanted, f"the model gives allocated "
                                                              f"{record.lookup.allocated} at offset {offset}")
            lookup = model.request(record.line)
            again = await bench.acquire((index + 5) % NUM_CORES, REQ_READ_SHARED, record.line)
            model.done(lookup)
            check_read(llc, again, lookup, f"after a miss at offset {offset} from the write of ALLOC_DIS="
                                           f"{int(disable)} ")
            held = not [cycle for cycle in reads(bench, record.line, again.accepted) if cycle <= again.done]
            bench.log.info("miss at offset %d from the write of ALLOC_DIS=%d: %s", offset, disable,
                           "allocated" if held else "not allocated")
            await bench.wait_done([bench.release(again.core, record.line)])
            model.evict(record.line)
    await llc.finish()
