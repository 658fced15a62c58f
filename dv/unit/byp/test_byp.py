import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, Event, FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.axi_channels import (AxiARSource, AxiARTransaction, AxiAWSource, AxiAWTransaction, AxiBSink,
                                        AxiRSink, AxiWSource, AxiWTransaction)

from byp_model import (DECERR, FIXED, INCR, LINE_W, OKAY, PAGE_W, SLVERR, WRAP, BankModel, Memory, beat_addresses,
                       beat_lanes, burst_is_legal)

SEED_OFFSET = int(os.environ.get("RWZ_SEED_OFFSET", "0"))
# a hang fails the test after a fixed number of cycles, whatever the wall time
WATCHDOG_NS = 150_000  # about four times the longest test
ERR_BYPASS_DECODE = 6

# window 0 and 2 serve, window 1 is not NC
WINDOWS = [(0x10000, 0x100FF, 1), (0x20000, 0x200FF, 0), (0x30010, 0x30013, 1)]
SERVED_BASE = 0x10000 << 12
SERVED_SIZE = 0x100 << 12


def pack_windows(windows):
    value = 0
    for index, (base, limit, nc) in enumerate(windows):
        value |= ((base << (PAGE_W + 1)) | (limit << 1) | nc) << (index * (2 * PAGE_W + 1))
    return value


def pack_holds(holds):
    value = 0
    for index, (base, limit) in enumerate(holds):
        value |= ((1 << (2 * PAGE_W)) | (base << PAGE_W) | limit) << (index * (2 * PAGE_W + 1))
    return value


def random_pause(rng, busy):
    while True:
        yield rng.random() < busy


async def setup(dut, seed, init_delay=3):
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    dut.rst_n.value = 0
    dut.swp_byp_init_done.value = 0
    dut.dec_byp_win.value = pack_windows(WINDOWS)
    dut.rcfg_byp_hold.value = 0
    for name in ("byp_awvalid", "byp_wvalid", "byp_arvalid", "byp_bready", "byp_rready", "ing_byp_piece_ready",
                 "trk_byp_wr_go_valid", "mem_byp_wb_ready", "mem_byp_b_valid", "mem_byp_r_valid"):
        getattr(dut, name).value = 0
    await ClockCycles(dut.clk, 4)
    dut.rst_n.value = 1
    memory = Memory()
    banks = BankModel(dut, memory, seed)
    for _ in range(init_delay):
        await RisingEdge(dut.clk)
        await ReadOnly()
        assert not int(dut.byp_awready.value) and not int(dut.byp_arready.value) and not int(dut.byp_wready.value), \
            "bypass port ready before the init walk finished"
    await FallingEdge(dut.clk)
    dut.swp_byp_init_done.value = 1
    return memory, banks


class ErrorMonitor:
    def __init__(self, dut):
        self.dut = dut
        self.events = []
        cocotb.start_soon(self.run())

    async def run(self):
        width = len(self.dut.byp_err)
        while True:
            await RisingEdge(self.dut.clk)
            await ReadOnly()
            if int(self.dut.byp_err_valid.value):
                value = int(self.dut.byp_err.value)
                cls = value >> (width - 3)
                count = (value >> (width - 8)) & 0x1F
                line = (value >> (width - 9 - LINE_W)) & ((1 << LINE_W) - 1)
                self.events.append((cls, count, line))


class Driver:
    """Bursts on the bypass port at the channel level, so that every burst type and size can be offered.

    Each burst's expected response is computed from the rules of the AXI4 specification and the memory
    image at the time the response is checked.
    """

    def __init__(self, dut, memory, seed, busy=0.3):
        self.dut = dut
        self.memory = memory
        self.rng = random.Random(seed)
        bus = AxiBus.from_prefix(dut, "byp")
        self.aw = AxiAWSource(bus.write.aw, dut.clk, dut.rst_n, reset_active_level=False)
        self.w = AxiWSource(bus.write.w, dut.clk, dut.rst_n, reset_active_level=False)
        self.b = AxiBSink(bus.write.b, dut.clk, dut.rst_n, reset_active_level=False)
        self.ar = AxiARSource(bus.read.ar, dut.clk, dut.rst_n, reset_active_level=False)
        self.r = AxiRSink(bus.read.r, dut.clk, dut.rst_n, reset_active_level=False)
        for channel in (self.aw, self.w, self.ar, self.b, self.r):
            channel.set_pause_generator(random_pause(random.Random(self.rng.random()), busy))
        self.writes = []  # in AW order: (id, want resp, done event)
        self.reads = []  # in AR order: (id, beats, want resp, done event, result)
        self.errors = []
        cocotb.start_soon(self.b_loop())
        cocotb.start_soon(self.r_loop())

    def served(self, addr, length, size, burst):
        page = addr >> 12
        hit = any(nc and base <= page <= limit for base, limit, nc in WINDOWS)
        return hit and burst_is_legal(addr, length, size, burst)

    async def write(self, addr, length, size, burst, data=None, strobes=None, bid=None, slverr=False, check=True):
        """Sends one write burst and returns once its B came back. data and strobes are per beat."""
        rng = self.rng
        bid = rng.randrange(16) if bid is None else bid
        count = length + 1
        if data is None:
            data = [rng.getrandbits(256) for _ in range(count)]
        if strobes is None:
            strobes = [rng.choice([(1 << 32) - 1, rng.getrandbits(32)]) for _ in range(count)]
        served = self.served(addr, length, size, burst)
        done = Event()
        want = OKAY if served and not slverr else (SLVERR if served else DECERR)
        self.writes.append((bid, want, done))
        await self.aw.send(AxiAWTransaction(awid=bid, awaddr=addr, awlen=length, awsize=size, awburst=burst))
        for beat in range(count):
            await self.w.send(AxiWTransaction(wdata=data[beat], wstrb=strobes[beat], wlast=int(beat == length)))
        await done.wait()
        if served and check:
            # the node writes only the strobed bytes inside each beat's lanes, later beats last
            want = {}
            for beat, beat_addr in enumerate(beat_addresses(addr, length, size, burst)):
                base = beat_addr & ~31
                for lane in beat_lanes(beat_addr, size):
                    if (strobes[beat] >> lane) & 1:
                        want[base + lane] = (data[beat] >> (8 * lane)) & 0xFF
            for byte_addr, want_byte in sorted(want.items()):
                got_byte = self.memory.get(byte_addr)
                if got_byte != want_byte:
                    self.errors.append(f"write {addr:#x} len {length} size {size} burst {burst}: byte {byte_addr:#x} "
                                       f"is {got_byte:#x}, want {want_byte:#x}")
                    return

    async def read(self, addr, length, size, burst, rid=None, slverr_lines=()):
        """Sends one read burst and checks every beat's active lanes against the memory image."""
        rid = self.rng.randrange(16) if rid is None else rid
        served = self.served(addr, length, size, burst)
        done = Event()
        result = []
        self.reads.append((rid, length + 1, done, result))
        await self.ar.send(AxiARTransaction(arid=rid, araddr=addr, arlen=length, arsize=size, arburst=burst))
        await done.wait()
        for beat, (beat_addr, (data, resp)) in enumerate(zip(beat_addresses(addr, length, size, burst), result)):
            if not served:
                if resp != DECERR or data != 0:
                    self.errors.append(f"read {addr:#x} beat {beat}: resp {resp} data {data:#x}, want DECERR zero")
                continue
            line = beat_addr >> 6
            want_resp = SLVERR if line in slverr_lines else OKAY
            if resp != want_resp:
                self.errors.append(f"read {addr:#x} beat {beat}: resp {resp} want {want_resp}")
            if want_resp != OKAY:
                continue
            base = beat_addr & ~31
            for lane in beat_lanes(beat_addr, size):
                if ((data >> (8 * lane)) & 0xFF) != self.memory.get(base + lane):
                    self.errors.append(f"read {addr:#x} len {length} size {size} burst {burst} beat {beat} "
                                       f"lane {lane} differs")
                    return

    async def b_loop(self):
        while True:
            b = await self.b.recv()
            if not self.writes:
                self.errors.append("B with no write outstanding")
                continue
            bid, want, done = self.writes.pop(0)
            if int(b.bid) != bid or int(b.bresp) != want:
                self.errors.append(f"B id {int(b.bid)} resp {int(b.bresp)}, want id {bid} resp {want}")
            done.set()

    async def r_loop(self):
        while True:
            r = await self.r.recv()
            if not self.reads:
                self.errors.append("R with no read outstanding")
                continue
            rid, count, done, result = self.reads[0]
            if int(r.rid) != rid:
                self.errors.append(f"R id {int(r.rid)} want {rid}")
            result.append((int(r.rdata), int(r.rresp)))
            if int(r.rlast) != int(len(result) == count):
                self.errors.append(f"RLAST {int(r.rlast)} on beat {len(result)} of {count}")
            if len(result) == count:
                self.reads.pop(0)
                done.set()


async def drain(dut, banks, limit=5000):
    for _ in range(limit):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if int(dut.u_chk.byp_idle.value) and banks.idle():
            return
    assert False, "bypass unit did not drain"


def finish(driver, banks):
    errors = driver.errors + banks.errors
    assert not errors, "\n".join(errors[:10])


def random_burst(rng, region_base, region_size):
    """A legal burst of any type and size inside the region."""
    burst = rng.choice([INCR, INCR, WRAP, FIXED])
    size = rng.randrange(6)
    if burst == WRAP:
        length = rng.choice([1, 3, 7, 15])
        addr = region_base + (rng.randrange(region_size) & ~((1 << size) - 1))
    elif burst == FIXED:
        length = rng.randrange(16)
        addr = region_base + rng.randrange(region_size)
    else:
        length = rng.randrange(min(256, 4096 >> size))
        addr = region_base + rng.randrange(region_size)
        aligned = addr & ~((1 << size) - 1)
        room = (4096 - (aligned % 4096)) >> size
        length = min(length, room - 1)
    return addr, length, size, burst


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def every_burst_type_and_size(dut):
    """Write then read back each burst type with every size, unaligned starts and random strobes."""
    seed = 1 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    driver = Driver(dut, memory, seed)
    rng = random.Random(seed)
    cases = []
    for size in range(6):
        for burst, lengths in ((INCR, [0, 1, 2, 7, 31]), (WRAP, [1, 3, 7, 15]), (FIXED, [0, 3, 15])):
            for length in lengths:
                cases.append((size, burst, length))
    for index, (size, burst, length) in enumerate(cases):
        region = SERVED_BASE + index * 0x1000
        if burst == WRAP:
            addr = region + 0x200 + (rng.randrange(0x200) & ~((1 << size) - 1))
        else:
            addr = region + rng.randrange(0x400)
        await driver.write(addr, length, size, burst)
        await driver.read(addr, length, size, burst)
        # a whole-line read of the area shows the bytes around the burst too
        await driver.read(addr & ~0x3F, 3, 5, INCR)
    await drain(dut, banks)
    finish(driver, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def random_concurrent(dut):
    """Four agents write and read back random bursts in their own regions, with many bursts in flight."""
    seed = 2 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    driver = Driver(dut, memory, seed, busy=0.2)

    async def agent(index):
        rng = random.Random(seed * 100 + index)
        base = SERVED_BASE + index * 0x8000
        for _ in range(25):
            addr, length, size, burst = random_burst(rng, base, 0x8000)
            await driver.write(addr, length, size, burst)
            await driver.read(addr, length, size, burst)

    agents = [cocotb.start_soon(agent(i)) for i in range(4)]
    for task in agents:
        await task
    await drain(dut, banks)
    finish(driver, banks)
    dut._log.info("pieces taken: %d", len(banks.taken))


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def responses_in_order(dut):
    """Bursts with mixed IDs overtake each other at the banks, and responses still leave in request order."""
    seed = 3 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    banks.latency = (1, 80)
    driver = Driver(dut, memory, seed, busy=0.1)
    rng = random.Random(seed)
    writes = []
    for index in range(24):
        addr = SERVED_BASE + 0x40000 + index * 0x200
        writes.append(cocotb.start_soon(driver.write(addr, rng.choice([0, 1, 3, 15]), 5, INCR, bid=rng.randrange(16))))
    for task in writes:
        await task
    reads = []
    for index in range(24):
        addr = SERVED_BASE + 0x40000 + index * 0x200
        reads.append(cocotb.start_soon(driver.read(addr, rng.choice([0, 1, 3, 15]), 5, INCR, rid=rng.randrange(16))))
    for task in reads:
        await task
    await drain(dut, banks)
    finish(driver, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def decode_errors(dut):
    """Bursts outside the NC windows or against the burst rules get DECERR, are logged and reach no bank."""
    seed = 4 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    monitor = ErrorMonitor(dut)
    driver = Driver(dut, memory, seed)
    bad = [
        (0x5000_0000, 3, 5, INCR),  # no window
        ((0x20000 << 12) + 0x40, 1, 5, INCR),  # window without NC
        (SERVED_BASE + 0xFE0, 1, 5, INCR),  # crosses 4 KiB
        (SERVED_BASE + 0x10, 3, 5, WRAP),  # unaligned WRAP
        (SERVED_BASE, 2, 5, WRAP),  # WRAP of three beats
        (SERVED_BASE, 16, 2, FIXED),  # FIXED past 16 beats
        ((0x30014 << 12), 0, 5, INCR),  # one page past window 2
    ]
    for addr, length, size, burst in bad:
        await driver.write(addr, length, size, burst)
        await driver.read(addr, length, size, burst)
    await drain(dut, banks)
    assert not banks.taken, f"pieces reached the banks: {banks.taken}"
    want = []
    for addr, _, _, _ in bad:
        want += [(ERR_BYPASS_DECODE, 1, addr >> 6)] * 2
    assert monitor.events == want, monitor.events
    # window 2 serves its last page
    await driver.write((0x30013 << 12) + 0xFC0, 1, 5, INCR)
    await driver.read((0x30013 << 12) + 0xFC0, 1, 5, INCR)
    await drain(dut, banks)
    assert len(monitor.events) == len(want)
    finish(driver, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def holds_wait_at_decode(dut):
    """A burst whose start page is in a hold range waits until the hold ends; others pass it."""
    seed = 5 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    driver = Driver(dut, memory, seed, busy=0.0)
    held_page = 0x10040
    dut.rcfg_byp_hold.value = pack_holds([(0, 0), (held_page, held_page)]) & ~(1 << (2 * PAGE_W))
    await ClockCycles(dut.clk, 2)
    write = cocotb.start_soon(driver.write(held_page << 12, 3, 5, INCR))
    read = cocotb.start_soon(driver.read((held_page << 12) + 0x400, 1, 5, INCR))
    await ClockCycles(dut.clk, 200)
    assert not write.done() and not read.done(), "held burst answered"
    assert not banks.taken, "held burst reached a bank"
    assert int(dut.byp_rcfg_win_busy.value) == 0, "a held burst counts as decoded"
    await FallingEdge(dut.clk)
    dut.rcfg_byp_hold.value = 0
    await write
    await read
    await drain(dut, banks)
    finish(driver, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def window_busy_while_in_flight(dut):
    """A window reads busy from decode of a served burst to its response."""
    seed = 6 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    banks.latency = (60, 60)
    driver = Driver(dut, memory, seed, busy=0.0)
    task = cocotb.start_soon(driver.write(SERVED_BASE + 0x80, 1, 5, INCR))
    seen_busy = False
    while not task.done():
        await RisingEdge(dut.clk)
        await ReadOnly()
        busy = int(dut.byp_rcfg_win_busy.value)
        assert busy & ~1 == 0, f"windows {busy:#x} busy"
        seen_busy |= bool(busy & 1)
    assert seen_busy
    await ClockCycles(dut.clk, 4)
    await ReadOnly()
    assert int(dut.byp_rcfg_win_busy.value) == 0
    await drain(dut, banks)
    finish(driver, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def memory_errors(dut):
    """A memory error on a piece gives SLVERR on its write burst, or on the read beats of that piece only."""
    seed = 7 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    driver = Driver(dut, memory, seed)
    bad_line = (SERVED_BASE + 0x2040) >> 6
    banks.write_err_lines.add(bad_line)
    banks.read_err_lines.add(bad_line)
    await driver.write(SERVED_BASE + 0x2000, 7, 5, INCR, slverr=True)
    await driver.write(SERVED_BASE + 0x3000, 7, 5, INCR)
    await driver.read(SERVED_BASE + 0x2000, 7, 5, INCR, slverr_lines={bad_line})
    await drain(dut, banks)
    finish(driver, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def axi_master_incr(dut):
    """The AXI master model writes and reads unaligned INCR data of any length, narrow and full width."""
    seed = 8 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    master = AxiMaster(AxiBus.from_prefix(dut, "byp"), dut.clk, dut.rst_n, reset_active_level=False)
    rng = random.Random(seed)
    for _ in range(40):
        size = rng.randrange(6)
        length = rng.randrange(1, 700)
        addr = SERVED_BASE + rng.randrange(SERVED_SIZE - 0x1000)
        data = bytes(rng.getrandbits(8) for _ in range(length))
        await master.write(addr, data, size=size, awid=rng.randrange(16))
        got = await master.read(addr, length, size=rng.randrange(6), arid=rng.randrange(16))
        assert got.data == data, f"read back of {length} bytes at {addr:#x} size {size} differs"
    tasks = []
    for index in range(8):
        addr = SERVED_BASE + 0x60000 + index * 0x800
        data = bytes(rng.getrandbits(8) for _ in range(300))
        tasks.append((addr, data, master.init_write(addr, data, size=5, awid=index)))
    for addr, data, event in tasks:
        await event.wait()
        assert event.data.resp == 0
    reads = [(addr, data, master.init_read(addr, len(data), size=5, arid=7)) for addr, data, _ in tasks]
    for addr, data, event in reads:
        await event.wait()
        assert event.data.data == data
    await drain(dut, banks)
    assert not banks.errors, banks.errors[:5]


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def reset_mid_traffic(dut):
    """A reset with bursts in flight leaves nothing behind, and a burst offered as init ends is served."""
    seed = 9 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    driver = Driver(dut, memory, seed)
    # these never complete: their responses are lost in the reset
    for index in range(6):
        cocotb.start_soon(driver.write(SERVED_BASE + index * 0x100, 7, 5, INCR))
        cocotb.start_soon(driver.read(SERVED_BASE + 0x8000 + index * 0x100, 7, 5, INCR))
    await ClockCycles(dut.clk, 40)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    dut.swp_byp_init_done.value = 0
    for _ in range(3):
        await ReadOnly()
        for name in ("byp_awready", "byp_wready", "byp_arready", "byp_bvalid", "byp_rvalid",
                     "byp_ing_piece_valid", "byp_mem_wb_valid", "byp_err_valid"):
            assert int(getattr(dut, name).value) == 0, f"{name} high in reset"
        await FallingEdge(dut.clk)
    # the SoC resets the master and the banks with the node
    banks.reset()
    driver.writes.clear()
    driver.reads.clear()
    for channel in (driver.aw, driver.w, driver.ar, driver.b, driver.r):
        channel.clear()
    dut.rst_n.value = 1
    for _ in range(3):
        await ReadOnly()
        assert not int(dut.byp_awready.value) and not int(dut.byp_arready.value), "ready before init done"
        await FallingEdge(dut.clk)
    dut.swp_byp_init_done.value = 1
    write = cocotb.start_soon(driver.write(SERVED_BASE + 0x40, 1, 5, INCR))
    await ReadOnly()
    assert int(dut.byp_awready.value), "no AW ready in the first cycle after init"
    await write
    await driver.read(SERVED_BASE + 0x40, 1, 5, INCR)
    await drain(dut, banks)
    finish(driver, banks)


@cocotb.test(timeout_time=WATCHDOG_NS, timeout_unit="ns")
async def overlapping_writes_in_order(dut):
    """Writes to the same bytes, in flight together, land in AW order, and a read after them sees the last."""
    seed = 10 + SEED_OFFSET
    memory, banks = await setup(dut, seed)
    banks.latency = (1, 60)
    driver = Driver(dut, memory, seed, busy=0.1)
    rng = random.Random(seed)
    for round_index in range(6):
        addr = SERVED_BASE + 0x70000 + round_index * 0x400 + rng.randrange(0x40)
        values = [[rng.getrandbits(256) for _ in range(8)] for _ in range(4)]
        tasks = [cocotb.start_soon(driver.write(addr, 7, 5, INCR, data=values[k], strobes=[(1 << 32) - 1] * 8,
                                                check=False)) for k in range(4)]
        for task in tasks:
            await task
        # later bursts overwrite earlier ones, so only the last one's bytes are checked
        want = {}
        for beat, beat_addr in enumerate(beat_addresses(addr, 7, 5, INCR)):
            for lane in beat_lanes(beat_addr, 5):
                want[(beat_addr & ~31) + lane] = (values[3][beat] >> (8 * lane)) & 0xFF
        wrong = [a for a, v in want.items() if memory.get(a) != v]
        assert not wrong, f"round {round_index}: {len(wrong)} bytes not from the last write"
        await driver.read(addr, 7, 5, INCR)
    await drain(dut, banks)
    finish(driver, banks)
