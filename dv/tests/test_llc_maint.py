import random

import cocotb

from common import expect, seed, top_test, watchdog
from env.bypass import LINE_BYTES
from env.channels import REL_WRITE_BACK, REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank, make_line
from env.firmware import IRQ_CMD_DONE, RWZ_IRQ_STATUS, CommandRefused
from env.l1_model import L1Config
from test_llc_bypass import line_burst
from test_llc_common import ALL_BASE, ALL_LIMIT, TARGET_LLC, line_range, start_slice, start_slice_bypass


def range_lines(base_line, count):
    return [base_line + index for index in range(count)]


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_maint_pass_outcomes(dut):
    inside = range_lines(make_line(0, 0x100, 0x180), 8)
    outside = range_lines(make_line(0, 0x100, 0x190), 2)
    bench, llc = await start_slice(dut, inside + outside)
    dirty, clean = inside[:4], inside[4:]
    for line in dirty + outside:
        await llc.held_dirty(line & 15, line)
    for line in clean:
        await llc.held_clean(line & 15, line)
    base, limit = line_range(inside)

    written, done = await llc.clean("clean", base, limit)
    for line in dirty:
        llc.writes(line, written, 1, done, "dirty in range, cleaned ")
        expect(bench.mems[line_bank(line)].read_line(line) == bench.model.golden(line),
               f"memory of line {line:#x} is stale after the LLC clean")
    for line in clean + outside:
        llc.no_write(line, written, done, "clean or out of range, cleaned ")
    for line in inside:
        record = await bench.acquire((line + 5) & 15, REQ_READ_SHARED, line)
        llc.no_read(record, "kept by the clean ")
        await bench.wait_done([bench.release(record.core, line)])

    await llc.held_dirty(dirty[0] & 15, dirty[0])
    written, done = await llc.clean("clean_inv", base, limit)
    llc.writes(dirty[0], written, 1, done, "dirty again, clean-invalidated ")
    for line in dirty[1:] + clean + outside:
        llc.no_write(line, written, done, "clean or out of range, clean-invalidated ")
    for line in inside:
        record = await bench.acquire((line + 7) & 15, REQ_READ_SHARED, line)
        llc.one_read(record, "after a clean-invalidate ")
    for line in outside:
        record = await bench.acquire((line + 7) & 15, REQ_READ_SHARED, line)
        llc.no_read(record, "out of the clean-invalidate's range ")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_llc_maint_scope_refused(dut):
    bench, llc = await start_slice(dut)
    before = await llc.counts()
    for scope, arg in (("core", 3), ("domain", 0)):
        value = await llc.fw.stage_maint("clean", scope, arg) | TARGET_LLC
        await llc.fw.issue(value)
        try:
            await llc.fw.wait_command(value, 20000)
            llc.expect(False, f"LLC MAINT with scope {scope} ran to CMD_DONE, expected it refused")
        except CommandRefused:
            pass
    after = await llc.counts()
    llc.expect(after[7] - before[7] == 2, f"refused-command counter rose by {after[7] - before[7]}, expected 2")
    await llc.finish()


def arrivals(bench):
    """(cycle, line, data) of every WriteBack RelComp and dirty snoop answer, where data reaches the node."""
    found = []
    for cycle, kind, core, item in bench.events:
        if kind == "relcomp" and item.opcode == REL_WRITE_BACK:
            found.append((cycle, item.line, item.data))
        elif kind == "srsp" and item["dirty"]:
            found.append((cycle, item["line"], item["data"]))
    return found


async def clean_beside_traffic(dut, op):
    rng = random.Random(seed() * 53 + len(op))
    inside = range_lines(make_line(0, 0x200, 0x1A0), 256)
    outside = range_lines(make_line(0, 0x200, 0x1B0), 256)
    pool = inside + outside
    config = L1Config(p_request=0.2, p_unique=0.5, p_clean_unique=0.2, p_release=0.05, p_access=0.3,
                      lines=pool, capacity=32)
    bench, llc = await start_slice(dut, pool, config)
    await bench.cycles(2500 + rng.randrange(200))
    base, limit = line_range(inside)
    value = await llc.maint_word(op, base, limit)
    # half of the cores keep to lines outside the range while the command runs, so that enough range lines
    # see no new data and can be checked
    for l1 in bench.l1[::2]:
        l1.config.lines = outside
    written = await llc.fw.issue(value)
    await llc.fw.wait_command(value, 60000)
    memory = {line: bench.mems[line_bank(line)].read_line(line) for line in inside}
    seen = bench.cycle

    last = {}
    late = set()
    for cycle, line, data in arrivals(bench):
        if line not in memory:
            continue
        if cycle >= written:
            late.add(line)
        else:
            last[line] = data
    checked = 0
    for line in inside:
        if line in late or line in bench.model.incoherent:
            continue
        expected = last.get(line, bench.memory_init[line])
        checked += 1
        expect(memory[line] == expected, f"memory of line {line:#x} at CMD_DONE (seen at cycle {seen}) is not the "
                                         f"last data that reached the node before the command write at {written}")
    bench.log.info("LLC %s from cycle %d: %d lines checked, %d written after the command", op, written, checked,
                   len(late))
    expect(checked >= 16, f"only {checked} lines of the range could be checked")
    await llc.finish(timeout=60000)


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_maint_clean_random_traffic(dut):
    await clean_beside_traffic(dut, "clean")


@cocotb.test()
@top_test
@watchdog(200000)
async def test_llc_maint_clean_inv_random_traffic(dut):
    await clean_beside_traffic(dut, "clean_inv")


@cocotb.test()
@top_test
@watchdog(120000)
async def test_llc_clean_with_pinned_dirty_way(dut):
    """An owner snoop pins a dirty way of the range while an LLC clean runs, held at the owner's SNP port
    for longer than the walk takes. CMD_DONE waits for the pin, and memory is current at CMD_DONE."""
    target = make_line(0, 0x300, 0x1C0)
    bench, llc = await start_slice(dut, [target])
    kept = await llc.held_dirty(1, target)
    await bench.acquire(2, REQ_READ_UNIQUE, target)
    newer = bench.random.getrandbits(512)
    bench.l1[2].write(target, newer)
    bench.l1[2].snp_block = True
    record = bench.request(3, REQ_READ_SHARED, target)
    await bench.cycles(40)
    base, limit = line_range([target])
    value = await llc.maint_word("clean", base, limit)
    written = await llc.fw.issue(value)
    await bench.cycles(6000)
    status = await llc.fw.read(RWZ_IRQ_STATUS)
    llc.expect(not status & IRQ_CMD_DONE, "CMD_DONE set while the owner snoop still pins a dirty way of the range")
    bench.l1[2].snp_block = False
    done = await llc.fw.wait_command(value, 60000)
    await bench.wait_done([record])
    memory = bench.mems[0].read_line(target)
    expect(memory in (kept, newer), f"memory of line {target:#x} at CMD_DONE ({done}, command at {written}) holds "
                                    f"{'the line before its WriteBack' if memory == bench.memory_init[target] else 'unknown data'}")
    await llc.finish()


# MAINTS BESIDE A BUSY DATA POOL
# A due sweep pass of an LLC MAINT also waits for room in its sub-array's data pool, so these tests keep that
# pool busy and let the passes wait. They check that every MAINT still ends, and memory at the end.
MAINT_WATCHDOG = 12000
WINDOW_TAG = 0x42000
MIXED = (4, 3, 2)


def tag_window(first_line, last_line):
    """The 4 KiB pages from the one holding first_line to the one holding last_line, as a byte range."""
    return first_line * LINE_BYTES & ~0xFFF, last_line * LINE_BYTES | 0xFFF


async def line_traffic(bench, rng, lines, stop, open_at_once=6):
    """One-line bypass reads and writes, full or strobed, at most open_at_once open and never two on a line."""
    busy = set()

    async def worker():
        while not stop():
            free = [line for line in lines if line not in busy]
            if not free:
                await bench.cycles(1)
                continue
            line = rng.choice(free)
            busy.add(line)
            await bench.run_burst(line_burst(rng, rng.random() < 0.5, line, full=rng.random() < 0.5))
            busy.discard(line)

    for task in [cocotb.start_soon(worker()) for _ in range(open_at_once)]:
        await task


async def maints(bench, llc, rng, count, ops, base, limit, gap):
    """count LLC MAINTs over [base, limit], each written once gap() cycles have passed and no command runs."""
    for index in range(count):
        await bench.cycles(gap())
        op = rng.choice(ops)
        written, done = await llc.clean(op, base, limit, timeout=MAINT_WATCHDOG)
        bench.log.info("LLC %s %d of %d from cycle %d to %d", op, index + 1, count, written, done)


async def maints_beside_traffic(bench, llc, rng, window, count, ops, base, limit, gap):
    stopped = []
    bypass = cocotb.start_soon(line_traffic(bench, rng, window, lambda: stopped))
    await maints(bench, llc, rng, count, ops, base, limit, gap)
    stopped.append(True)
    await bypass
    for l1 in bench.l1:
        l1.config.p_store = 0.0
    await bench.wait_bypass_idle(20000)
    expect(bench.byp_stats["writes"] > 20 and bench.byp_stats["reads"] > 20,
           f"too little DMA traffic {bench.byp_stats}")
    await llc.finish(timeout=30000)


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_maint_held_subarray_pool(dut):
    """LLC clean or clean-invalidate MAINTs of the whole range on 1,500-cycle ticks while every core offers a
    request in every cycle on 96 lines of eight even sets of bank 0, stores and releases, and DMA reads and
    writes 24 window lines of the same sets, six open at a time."""
    rng = random.Random(seed() * 59 + 1)
    sets = range(0x100, 0x110, 2)
    lines = [make_line(0, set_index, tag) for set_index in sets for tag in rng.sample(range(1, 0x1000), 12)]
    config = L1Config(p_request=0.0, mix=MIXED, p_store=0.6, p_release=0.2, capacity=4, lines=lines)
    bench, llc = await start_slice_bypass(dut, lines, config)
    for bank, memory in enumerate(bench.mems):
        memory.random_latency(2, 6, seed() * 2 + bank)
    base, limit = tag_window(make_line(0, sets[0], WINDOW_TAG), make_line(0, sets[-1], WINDOW_TAG + 2))
    await bench.window_set(0, base, limit, 1)
    window = [make_line(0, set_index, WINDOW_TAG + tag) for set_index in sets for tag in range(3)]
    for line in window:
        bench.fill(line * LINE_BYTES, LINE_BYTES)
    for l1 in bench.l1:
        l1.config.p_request = 1.0

    # a tick that falls while a command runs is skipped
    begin = bench.cycle
    ticks = iter(range(1500, 1 << 30, 1500))

    def gap():
        tick = next(ticks)
        while begin + tick < bench.cycle:
            tick = next(ticks)
        return begin + tick - bench.cycle

    await maints_beside_traffic(bench, llc, rng, window, 4, ("clean", "clean_inv"), ALL_BASE, ALL_LIMIT, gap)


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_maint_crowded_window(dut):
    """LLC cleans of an NC window after gaps of 200 to 800 cycles while mixed core traffic crowds 12 lines into
    each of four sets of both banks inside it, and DMA reads and writes four more lines of each set."""
    rng = random.Random(seed() * 59 + 2)
    base, limit = tag_window(make_line(0, 0, WINDOW_TAG), make_line(1, 1023, WINDOW_TAG + 15))
    sets = rng.sample(range(1024), 4)
    lines = [make_line(bank, set_index, WINDOW_TAG + tag) for set_index in sets for bank in (0, 1)
             for tag in range(12)]
    window = [make_line(bank, set_index, WINDOW_TAG + tag) for set_index in sets for bank in (0, 1)
              for tag in range(12, 16)]
    config = L1Config(p_request=0.0, mix=MIXED, p_store=0.6, p_release=0.2, capacity=4, snp_ready=0.9,
                      rsp_ready=0.9, srsp_delay=(0, 4), lines=lines)
    bench, llc = await start_slice_bypass(dut, lines, config)
    for bank, memory in enumerate(bench.mems):
        memory.random_latency(2, 8, seed() * 2 + bank)
    await bench.window_set(0, base, limit, 1)
    for line in window:
        bench.fill(line * LINE_BYTES, LINE_BYTES)
    for l1 in bench.l1:
        l1.config.p_request = 1.0
    await maints_beside_traffic(bench, llc, rng, window, 4, ("clean",), base, limit,
                                lambda: rng.randrange(200, 800))
