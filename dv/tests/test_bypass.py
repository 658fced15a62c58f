import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common import allocation_off, expect, seed, start_bench, top_test
from env.bypass import (
    DECERR, FIXED, INCR, LINE_BYTES, OKAY, PAGE_BYTES, RESERVED_BURST, RESP_NAMES, SLVERR, WRAP, BypassBench, unpause,
    legal, make_burst, random_burst,
)
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank
from env.firmware import ERR_BYPASS_DECODE
from env.l1_model import L1Config
from test_random import address_pool

WINDOW = 0x8_4000_0000          # window 0, 64 KiB
WINDOW_SIZE = 0x10000
OLD_RANGE = 0x8_5000_0000       # window 1 before and after a WINDOW command
NEW_RANGE = 0x8_5100_0000
RANGE_SIZE = 0x4000
OUTSIDE = 0x8_6000_0000
CLOSED = 0x8_7000_0000          # window 2, staged with NC clear

# whole-test watchdog in simulated time, 10 ns a cycle; each burst also has its own
WATCHDOG_US = 4000


async def start(dut, lines=(), config=None, latency=80):
    return await start_bench(BypassBench(dut, seed=seed(), l1_config=config or L1Config(), latency=latency,
                                         lines=lines))


async def open_window(bench, index=0, base=WINDOW, size=WINDOW_SIZE, fill=True):
    await bench.window_set(index, base, base + size - 1, 1)
    if fill:
        bench.fill(base, size)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_burst_types(dut):
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 1)
    await open_window(bench)
    cursor = 0
    for kind in (INCR, WRAP, FIXED):
        for size in range(6):
            for aligned in (True, False):
                if kind == WRAP and not aligned:
                    continue
                for bank in (0, 1):
                    nbytes = 1 << size
                    length = {INCR: rng.choice((1, 2, 5, 16, 33)), WRAP: rng.choice((2, 4, 8, 16)),
                              FIXED: rng.choice((1, 3, 16))}[kind]
                    page = WINDOW + (cursor % 16) * PAGE_BYTES
                    cursor += 1
                    addr = page + rng.randrange(0, PAGE_BYTES // 2, 2 * LINE_BYTES) + bank * LINE_BYTES
                    addr += rng.randrange(LINE_BYTES) // nbytes * nbytes
                    if not aligned:
                        addr += rng.randrange(1, nbytes) if nbytes > 1 else 0
                    if not legal(addr, length, size, kind):
                        length = 1 if kind != WRAP else 2
                        addr = addr // nbytes * nbytes if kind == WRAP else addr
                    write = await bench.run_burst(make_burst(rng, True, addr, length, size, kind))
                    read = await bench.run_burst(make_burst(rng, False, addr, length, size, kind))
                    bench.checker.raise_if_failed()
                    bench.log.info("%s B at %d, %s last R at %d", write, write.done, read, read.done)
    # a full-size INCR burst of 256 narrow beats and one of 128 full beats over a whole page
    await bench.run_burst(make_burst(rng, True, WINDOW + 3 * PAGE_BYTES, 256, 4, INCR))
    await bench.run_burst(make_burst(rng, False, WINDOW + 3 * PAGE_BYTES, 128, 5, INCR))
    await bench.run_burst(make_burst(rng, True, WINDOW + 5 * PAGE_BYTES, 128, 5, INCR, strobe_density=0.5))
    await bench.run_burst(make_burst(rng, False, WINDOW + 5 * PAGE_BYTES, 256, 4, INCR))
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_decerr(dut):
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 2)
    await open_window(bench)
    await bench.driver.window_set(2, CLOSED, CLOSED + PAGE_BYTES - 1, 0)
    bench.fill(OUTSIDE, 2 * PAGE_BYTES)
    bench.fill(CLOSED, PAGE_BYTES)
    await bench.clear_capture()
    before = await bench.error_count(ERR_BYPASS_DECODE)
    bursts = [
        make_burst(rng, True, OUTSIDE + 0x40, 4, 5, INCR),
        make_burst(rng, False, OUTSIDE + 0x100, 8, 5, INCR),
        make_burst(rng, False, OUTSIDE, 128, 5, INCR),
        make_burst(rng, True, OUTSIDE + PAGE_BYTES + 0x13, 17, 2, INCR),
        make_burst(rng, False, OUTSIDE + 0x80, 16, 4, WRAP),
        make_burst(rng, True, OUTSIDE + 0x200, 5, 3, FIXED),
        make_burst(rng, False, OUTSIDE + 0x3C1, 1, 0, FIXED),
        make_burst(rng, True, CLOSED + 0x40, 2, 5, INCR),
        make_burst(rng, False, CLOSED + 0x80, 3, 5, INCR),
        # bursts that start in an active window but break the served burst rules
        make_burst(rng, True, WINDOW + 0x100, 2, 5, RESERVED_BURST, illegal=True),
        make_burst(rng, False, WINDOW + 0x140, 2, 5, RESERVED_BURST, illegal=True),
        make_burst(rng, True, WINDOW + 0x200, 3, 5, WRAP, illegal=True),
        make_burst(rng, False, WINDOW + 0x210, 4, 5, WRAP, illegal=True),
        make_burst(rng, True, WINDOW + 0x400, 17, 3, FIXED, illegal=True),
        make_burst(rng, True, WINDOW + 0x1F80, 8, 5, INCR, illegal=True),
        make_burst(rng, False, WINDOW + 0x2FC0, 4, 5, INCR, illegal=True),
    ]
    first = bursts[0]
    for burst in bursts:
        burst.expect_resp = DECERR
        await bench.run_burst(burst)
        # a good burst between the bad ones is still served
        await bench.run_burst(make_burst(rng, burst.write, WINDOW + rng.randrange(0, 0x8000, 64), 2, 5, INCR))
    after = await bench.error_count(ERR_BYPASS_DECODE)
    info, address = await bench.captured()
    expect(after - before == len(bursts), f"class 6 counter went from {before} to {after} for {len(bursts)} bursts")
    expect(info & 1 and (info >> 4 & 7) == ERR_BYPASS_DECODE,
           f"RWZ_ERR_INFO {info:#x}, expected a valid capture of class {ERR_BYPASS_DECODE}")
    expect(address >> 6 == first.addr >> 6, f"captured address {address:#x}, expected the line of {first.addr:#x}")
    expect(bench.check_image(), "a DECERR write changed memory")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_outstanding_order(dut):
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 3)
    await open_window(bench)
    bench.fill(OUTSIDE, PAGE_BYTES)
    master = bench.master
    for index, channel in enumerate((master.write_if.b_channel, master.read_if.r_channel)):
        channel.set_pause_generator(iter(lambda r=random.Random(index): r.random() < 0.3, None))
    tasks = []
    for round_index in range(4):
        # long bursts first, so a slave that answers by ID or by size would return the short ones early
        for index in range(12):
            # each burst has its own 2 KiB, so no two open bursts share a line
            write_region = WINDOW + index * 0x800
            read_region = WINDOW + 0x8000 + index * 0x800
            length = 64 if index % 4 == 0 else rng.randint(1, 4)
            burst_id = rng.choice((index % 16, 3))
            if index == 5:
                for write in (True, False):
                    bad = make_burst(rng, write, OUTSIDE + 0x40 * index, length, 5, INCR, burst_id=burst_id)
                    bad.expect_resp = DECERR
                    tasks.append(bench.start_burst(bad))
                continue
            offset = rng.randrange(0, 0x800 - length * 32 + 1, 32)
            tasks.append(bench.start_burst(make_burst(rng, True, write_region + offset, length, 5, INCR,
                                                      burst_id=burst_id)))
            tasks.append(bench.start_burst(make_burst(rng, False, read_region + offset, length, 5, INCR,
                                                      burst_id=burst_id)))
        await bench.wait_bursts(tasks)
        tasks = []
        outstanding = max_outstanding(bench)
        bench.log.info("round %d: up to %s bursts accepted and unanswered at once", round_index, outstanding)
    # overlapping writes of one line with different IDs land in AW order
    for round_index in range(4):
        line_address = WINDOW + 0x4000 + round_index * 0x100
        tasks = [bench.start_burst(make_burst(rng, True, line_address + rng.randrange(0, 64, 32), rng.randint(1, 2), 5,
                                              INCR, burst_id=index, strobe_density=0.5)) for index in range(6)]
        await bench.wait_bursts(tasks)
        expect(bench.check_image(range(line_address // LINE_BYTES, line_address // LINE_BYTES + 3)),
               "overlapping bypass writes did not land in AW order")
    for channel in (master.write_if.b_channel, master.read_if.r_channel):
        unpause(channel)
    outstanding = max_outstanding(bench)
    expect(outstanding[0] > 1 and outstanding[1] > 1,
           f"at most {outstanding} write and read bursts were outstanding at once, the test needs several")
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()


def max_outstanding(bench):
    result = []
    for write in (True, False):
        events = []
        for burst in bench.bursts:
            if burst.write == write and burst.accepted >= 0 and burst.done >= 0:
                events += [(burst.accepted, 1), (burst.done, -1)]
        level = peak = 0
        for _, step in sorted(events, key=lambda item: (item[0], item[1])):
            level += step
            peak = max(peak, level)
        result.append(peak)
    return result


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_coherent_order(dut):
    """Bypass writes behind WriteBacks and dirty snoop data of the same line, and coherent reads behind bypass
    writes."""
    base = WINDOW + 0x8000
    mixed = [base // LINE_BYTES + index for index in range(96)]
    bench = await start(dut, lines=mixed)
    rng = random.Random(seed() * 31 + 4)
    await open_window(bench, fill=False)
    # the orders are checked in memory after each pair, so allocation is disabled to send the WriteBacks, the
    # dirty answers and the bypass writes to the memory port instead of keeping them in the slice
    await allocation_off(bench)
    cursor = iter(mixed)

    def partial_write(line):
        return make_burst(rng, True, line * LINE_BYTES, 2, 5, INCR, strobe_density=0.5)

    def merged(value, burst):
        raw = bytearray(value.to_bytes(LINE_BYTES, "little"))
        for address, byte in burst.written().items():
            raw[address % LINE_BYTES] = byte
        return int.from_bytes(raw, "little")

    def settle(line, value):
        bench.model.record(line).versions.append(value)
        bench.image[line] = bytearray(value.to_bytes(LINE_BYTES, "little"))

    # WriteBack, then a bypass write sent some cycles after the REL transfer; after RelComp the order is fixed
    for offset in list(range(0, 12)) + [None]:
        line = next(cursor)
        dirty = rng.getrandbits(512)
        await bench.acquire(1, REQ_READ_UNIQUE, line)
        bench.l1[1].write(line, dirty)
        release = bench.release(1, line)
        if offset is None:
            await bench.wait_done([release])
        else:
            await bench.wait_until(lambda: release.accepted >= 0, 2000, f"{release} accepted")
            await bench.cycles(offset)
        burst = partial_write(line)
        sent = bench.cycle
        ordered = release.done >= 0
        await bench.run_burst(burst, check=False)
        await bench.wait_done([release])
        expect(burst.resp == OKAY, f"{burst} answered {RESP_NAMES.get(burst.resp)}")
        await bench.cycles(bench.latency + 20)
        actual = bench.mems[line_bank(line)].read_line(line)
        both = merged(dirty, burst)
        bench.log.info("WriteBack line %#x RelComp at %d, bypass write sent at %d: %s", line, release.done, sent,
                       "bypass last" if actual == both else "WriteBack last" if actual == dirty else "neither")
        if ordered:
            expect(actual == both, f"bypass write of line {line:#x} sent after its WriteBack's RelComp was "
                                   "overtaken by the WriteBack" if actual == dirty else
                                   f"line {line:#x} holds neither order's value")
        else:
            expect(actual in (both, dirty), f"line {line:#x} holds neither order's value after a WriteBack and a "
                                            "bypass write")
        settle(line, actual)

    # dirty data from a SnpShared, then a bypass write sent some cycles after the reader's REQ
    for offset in list(range(0, 40, 3)) + [None]:
        line = next(cursor)
        dirty = rng.getrandbits(512)
        await bench.acquire(2, REQ_READ_UNIQUE, line)
        bench.l1[2].write(line, dirty)
        reader = bench.request(3, REQ_READ_SHARED, line)
        if offset is None:
            await bench.wait_done([reader])
        else:
            await bench.wait_until(lambda: reader.accepted >= 0, 2000, f"{reader} accepted")
            await bench.cycles(offset)
        ordered = reader.done >= 0
        burst = partial_write(line)
        await bench.run_burst(burst, check=False)
        await bench.wait_done([reader])
        expect(reader.data == dirty, f"{reader} did not get the owner's dirty data")
        await bench.wait_done([bench.release(2, line), bench.release(3, line)])
        await bench.cycles(bench.latency + 20)
        actual = bench.mems[line_bank(line)].read_line(line)
        both = merged(dirty, burst)
        if ordered:
            expect(actual == both, f"bypass write of line {line:#x} sent after the snooped data reached the reader "
                                   "was overtaken by the dirty write" if actual == dirty else
                                   f"line {line:#x} holds neither order's value")
        else:
            expect(actual in (both, dirty), f"line {line:#x} holds neither order's value after dirty snoop data and "
                                            "a bypass write")
        settle(line, actual)

    # a bypass write, then a coherent read right after its B
    for gap in range(0, 6):
        line = next(cursor)
        burst = partial_write(line)
        base_value = bench.mems[line_bank(line)].read_line(line)
        await bench.run_burst(burst, check=False)
        settle(line, merged(base_value, burst))
        if gap:
            await bench.cycles(gap)
        record = await bench.acquire(4 + gap % 4, REQ_READ_SHARED if gap % 2 else REQ_READ_UNIQUE, line)
        expect(record.data == bench.model.golden(line), f"{record} after a bypass write did not see its data")

    # coherent writes, then bypass reads of the line
    for gap in range(0, 6):
        line = next(cursor)
        dirty = rng.getrandbits(512)
        await bench.acquire(8, REQ_READ_UNIQUE, line)
        bench.l1[8].write(line, dirty)
        if gap % 2:
            reader = await bench.acquire(9, REQ_READ_SHARED, line)
            expect(reader.data == dirty, f"{reader} missed the owner's data")
        else:
            await bench.wait_done([bench.release(8, line)])
        if gap > 1:
            await bench.cycles(gap)
        bench.image[line] = bytearray(dirty.to_bytes(LINE_BYTES, "little"))
        read = await bench.run_burst(make_burst(rng, False, line * LINE_BYTES, 2, 5, INCR))
        expect(read.resp != DECERR, f"{read} got DECERR")
    bench.checker.raise_if_failed()
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_window_change_in_flight(dut):
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 5)
    await open_window(bench)
    await open_window(bench, 1, OLD_RANGE, RANGE_SIZE)
    bench.fill(NEW_RANGE, RANGE_SIZE)
    master = bench.master

    # a long write into the old range with its W beats trickling in
    slow = random.Random(5)
    master.write_if.w_channel.set_pause_generator(iter(lambda: slow.random() < 0.9, None))
    in_flight = make_burst(rng, True, OLD_RANGE + 0x800, 64, 5, INCR, strobe_density=0.8)
    in_flight_task = bench.start_burst(in_flight, check=False)
    await bench.wait_until(lambda: in_flight.accepted >= 0 and in_flight.w_taken >= 2, 3000,
                           "the in-flight write to be accepted")

    command_start = bench.cycle
    irq_cycle = []

    def watch_irq(cycle):
        if not irq_cycle and cycle > command_start and int(dut.node_irq.value):
            irq_cycle.append(cycle)

    bench.cycle_hooks.append(watch_irq)
    command = cocotb.start_soon(bench.driver.window_set(1, NEW_RANGE, NEW_RANGE + RANGE_SIZE - 1, 1))
    await bench.cycles(20)

    # bursts that arrive while the command runs
    old_late = make_burst(rng, True, OLD_RANGE + 0x100, 2, 5, INCR)
    old_late.expect_resp = DECERR
    new_late = make_burst(rng, True, NEW_RANGE + 0x100, 2, 5, INCR)
    new_late.expect_resp = OKAY
    new_read = make_burst(rng, False, NEW_RANGE + 0x1000, 4, 5, INCR)
    new_read.expect_resp = OKAY
    other = make_burst(rng, False, WINDOW + 0x2000, 4, 5, INCR)
    other_task = cocotb.start_soon(bench.run_burst(other))
    late = [cocotb.start_soon(bench.run_burst(burst, check=False)) for burst in (old_late, new_late, new_read)]
    await bench.cycles(300)
    unpause(master.write_if.w_channel)
    await command
    await in_flight_task
    for task in late:
        await task
    await other_task
    bench.windows[1] = (NEW_RANGE, NEW_RANGE + RANGE_SIZE - 1)
    bench.note_windows()
    bench.cycle_hooks.remove(watch_irq)
    done = irq_cycle[0] if irq_cycle else bench.cycle
    bench.log.info("in-flight write B at %d, WINDOW done at %d, late bursts %s, other read done at %d",
                   in_flight.done, done, [(b.sequence, b.done, RESP_NAMES.get(b.resp)) for b in
                                          (old_late, new_late, new_read)], other.done)
    expect(in_flight.resp == OKAY, f"{in_flight} decoded before the WINDOW answered {RESP_NAMES.get(in_flight.resp)}")
    expect(in_flight.done <= done, f"WINDOW finished at {done} before the in-flight write's B at {in_flight.done}")
    expect(other.done < done, f"a read outside both ranges finished at {other.done}, after the WINDOW at {done}")
    for burst in (old_late, new_late):
        expect(burst.resp == burst.expect_resp, f"{burst} sent during the WINDOW answered "
                                                f"{RESP_NAMES.get(burst.resp)}, expected {RESP_NAMES[burst.expect_resp]}")
    bench.check_burst(new_read)
    bench.checker.raise_if_failed()
    # after the swap the old range is closed and the new one is served
    await bench.run_burst(make_burst(rng, False, OLD_RANGE + 0x40, 2, 5, INCR))
    await bench.run_burst(make_burst(rng, True, NEW_RANGE + 0x2000, 8, 5, INCR, strobe_density=0.6))
    await bench.run_burst(make_burst(rng, False, NEW_RANGE + 0x2000, 8, 5, INCR))
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()


async def dma_traffic(bench, rng, regions, stop, outstanding=8, bad=0.03):
    """Random bursts in the regions, never two open bursts on one line when either writes."""
    tasks = []
    while not stop():
        tasks = [task for task in tasks if not task.done()]
        if len(tasks) >= outstanding:
            await FallingEdge(bench.dut.clk)
            continue
        base, span = rng.choice(regions)
        write = rng.random() < 0.5
        if rng.random() < bad:
            burst = random_burst(rng, OUTSIDE, PAGE_BYTES, write, max_len=16)
            burst.expect_resp = DECERR
        else:
            burst = random_burst(rng, base, span, write, max_len=32)
            busy = set()
            for other in bench.write_open + bench.read_open + list(bench.aw_order) + list(bench.ar_order):
                if other.write or write:
                    busy.update(other.lines)
            if busy & set(burst.lines):
                await FallingEdge(bench.dut.clk)
                continue
        tasks.append(bench.start_burst(burst))
        await FallingEdge(bench.dut.clk)
    for task in tasks:
        await task


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_random_mixed(dut):
    rng = random.Random(seed() * 31 + 6)
    lines = address_pool(rng, spread=256)
    config = L1Config(p_request=0.2, p_unique=0.4, p_clean_unique=0.3, p_release=0.02, p_access=0.3,
                      snp_ready=0.8, rsp_ready=0.8, srsp_delay=(0, 4), lines=lines, capacity=48)
    bench = await start(dut, lines=lines, config=config)
    await open_window(bench)
    await open_window(bench, 3, OLD_RANGE, RANGE_SIZE)
    for bank, memory in enumerate(bench.mems):
        memory.backpressure(0.2, seed() + bank)
    master = bench.master
    for index, channel in enumerate((master.write_if.b_channel, master.read_if.r_channel)):
        channel.set_pause_generator(iter(lambda r=random.Random(index + 7): r.random() < 0.2, None))
    begin = bench.cycle
    run_cycles = 6000
    await dma_traffic(bench, rng, [(WINDOW, WINDOW_SIZE), (OLD_RANGE, RANGE_SIZE)],
                      lambda: bench.cycle - begin >= run_cycles)
    await bench.wait_bypass_idle(20000)
    bench.report_bypass(bench.cycle - begin, "bypass_random")
    for memory in bench.mems:
        # backpressure(0) stops the pause generators but can leave a channel paused, so unpause them here
        for channel in memory.channels():
            unpause(channel)
    expect(bench.byp_stats["writes"] > 20 and bench.byp_stats["reads"] > 20, f"too little DMA traffic "
                                                                            f"{bench.byp_stats}")
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish(60000)


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_bandwidth(dut):
    """Bypass traffic alone, full-line INCR bursts with up to 16 outstanding, reported with no target."""
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 7)
    await open_window(bench)
    begin = bench.cycle
    tasks = []
    for index in range(256):
        write = index % 2 == 0
        addr = WINDOW + (index % 32) * 0x800
        tasks.append(bench.start_burst(make_burst(rng, write, addr if write else addr + 0x400, 32, 5, INCR)))
        while sum(1 for task in tasks if not task.done()) >= 16:
            await FallingEdge(dut.clk)
    for task in tasks:
        await task
    bench.report_bypass(bench.cycle - begin, "bypass_alone")
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_reset_mid_traffic(dut):
    rng = random.Random(seed() * 31 + 8)
    lines = address_pool(rng, spread=128)
    config = L1Config(p_request=0.3, p_unique=0.4, p_clean_unique=0.4, p_release=0.03, p_access=0.4,
                      snp_ready=0.7, rsp_ready=0.7, srsp_delay=(0, 6), lines=lines, capacity=48)
    bench = await start(dut, lines=lines, config=config)
    await open_window(bench)
    for burst_cycles in (1200, rng.randint(300, 900), rng.randint(100, 400)):
        begin = bench.cycle
        traffic = cocotb.start_soon(dma_traffic(bench, rng, [(WINDOW, WINDOW_SIZE)],
                                                lambda: bench.cycle - begin >= burst_cycles or bench.in_reset))
        await bench.cycles(burst_cycles)
        expect(bench.byp_stats["writes"] + bench.byp_stats["reads"] > 0, "no DMA traffic before the reset")
        await bench.reset(6)
        await traffic
        # queued before the first cycle after reset ends; no window is active after reset
        first = make_burst(rng, True, WINDOW + 0x40, 2, 5, INCR)
        first.expect_resp = DECERR
        first_task = bench.start_burst(first)
        await FallingEdge(dut.clk)
        await ReadOnly()
        expect(int(dut.byp_awvalid.value), "the first burst after reset was not presented in the first cycle")
        await first_task
        expect(first.accepted - bench.reset_release >= 512, f"first AW after reset taken at "
                                                            f"{first.accepted - bench.reset_release} cycles")
        await open_window(bench, fill=False)
        check = await bench.run_burst(make_burst(rng, False, WINDOW + 0x1000, 8, 5, INCR))
        responses = [RESP_NAMES[resp] for _, resp, _ in check.rdata]
        expect(responses == ["OKAY"] * check.length, f"{check} after reset answered {responses}")
    await bench.cycles(500)
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_memory_error(dut):
    bench = await start(dut)
    rng = random.Random(seed() * 31 + 9)
    await open_window(bench)
    failing = (WINDOW + 0x3080) // LINE_BYTES
    for memory in bench.mems:
        memory.read_if.error_lines.add(failing)
        memory.write_if.error_lines.add(failing)
    read = make_burst(rng, False, (failing - 1) * LINE_BYTES, 8, 5, INCR)
    read.expect_resp = SLVERR
    await bench.run_burst(read)
    # SLVERR on every beat of the failing line's piece, OKAY on the others
    expected = [SLVERR if (read.addr + 32 * beat) // LINE_BYTES == failing else OKAY for beat in range(8)]
    actual = [resp for _, resp, _ in read.rdata]
    expect(actual == expected, f"{read} answered {[RESP_NAMES[r] for r in actual]}, expected "
                               f"{[RESP_NAMES[r] for r in expected]}")
    write = make_burst(rng, True, (failing - 2) * LINE_BYTES, 8, 5, INCR)
    write.expect_resp = SLVERR
    await bench.run_burst(write)
    # the memory model stores the data of a failed write as well
    bench.apply(write.written())
    fine = [make_burst(rng, False, WINDOW + 0x5000, 8, 5, INCR), make_burst(rng, True, WINDOW + 0x5400, 8, 5, INCR)]
    for burst in fine:
        await bench.run_burst(burst)
    for memory in bench.mems:
        memory.read_if.error_lines.discard(failing)
        memory.write_if.error_lines.discard(failing)
    again = await bench.run_burst(make_burst(rng, False, (failing - 1) * LINE_BYTES, 8, 5, INCR))
    expect(all(resp == OKAY for _, resp, _ in again.rdata),
           f"{again} answered {[RESP_NAMES[resp] for _, resp, _ in again.rdata]} after the memory recovered")
    bench.image.pop(failing, None)
    expect(bench.check_image([line for line in bench.image if line != failing]),
           "memory differs from the bypass image")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_bypass_no_starvation(dut):
    rng = random.Random(seed() * 31 + 10)
    lines = address_pool(rng, spread=1024)
    config = L1Config(p_request=1.0, p_unique=0.5, p_clean_unique=0.0, p_release=0.0, p_access=0.05,
                      lines=lines, capacity=256)
    bench = await start(dut, lines=lines, config=config)
    await open_window(bench)
    slice_cycles = 500
    slices = 8
    begin = bench.cycle
    stop = begin + slice_cycles * slices
    traffic = cocotb.start_soon(dma_traffic(bench, rng, [(WINDOW, WINDOW_SIZE)], lambda: bench.cycle >= stop,
                                            outstanding=16, bad=0.0))
    progress = []
    for _ in range(slices):
        bytes_before = bench.byp_stats["write_bytes"] + bench.byp_stats["read_bytes"]
        responses_before = bench.model.stats["responses"]
        per_core_before = [sum(1 for e in bench.events if e[1] == "rsp" and e[2] == core) for core in range(16)]
        await bench.cycles(slice_cycles)
        per_core = [sum(1 for e in bench.events if e[1] == "rsp" and e[2] == core) - per_core_before[core]
                    for core in range(16)]
        progress.append((bench.byp_stats["write_bytes"] + bench.byp_stats["read_bytes"] - bytes_before,
                         bench.model.stats["responses"] - responses_before, min(per_core)))
    await traffic
    await bench.wait_bypass_idle(20000)
    bench.log.info("per %d cycles: (bypass bytes, core responses, fewest responses of one core) %s", slice_cycles,
                   progress)
    bench.report_bypass(stop - begin, "bypass_saturated")
    bench.metric("core_responses_per_cycle_with_bypass", f"{sum(p[1] for p in progress) / (stop - begin):.3f}",
                 " none")
    for index, (byp_bytes, responses, fewest) in enumerate(progress):
        expect(byp_bytes > 0, f"no bypass burst finished in slice {index}: {progress}")
        expect(fewest > 0, f"a core got no response in slice {index}: {progress}")
    expect(bench.check_image(), "memory differs from the bypass image")
    await bench.finish(60000)
