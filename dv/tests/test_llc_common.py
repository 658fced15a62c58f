import itertools

from common import reads, seed, start_bench, start_with_firmware
from env.bench import _u
from env.bypass import LINE_BYTES, BypassBench
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank, line_set, make_line
from env.firmware import RWZ_BUILD, RWZ_CNT, RWZ_IRQ_STATUS, CommandRefused
from env.l1_model import L1Config

# LLC REGISTERS
RWZ_LLC_CTRL = 0x080
RWZ_LLC_ERR_INFO = 0x084
RWZ_LLC_ERR_ADDR_LO = 0x088
RWZ_LLC_ERR_ADDR_HI = 0x08C
RWZ_LLC_CNT = 0x090
RWZ_LLC_HIT = 0x0A0
RWZ_LLC_MISS = 0x0A8
RWZ_LLC_DIRTY_EVICT = 0x0B0
RWZ_LLC_INJ_CTRL = 0x0C0
RWZ_LLC_INJ_MASK_LO = 0x0C4
RWZ_LLC_INJ_MASK_MID = 0x0C8
RWZ_LLC_INJ_MASK_HI = 0x0CC

# FIELDS AND VALUES
ALLOC_DIS = 1
TARGET_LLC = 1 << 11
LLC_WAYS = 8
BUILD_WITH_SLICE = 0x08400A10
IRQ_ENABLE_WITH_SLICE = 0x00001502
CMD_READBACK_WITH_SLICE = 0x000F0F73
ARRAY_TAG = 0
ARRAY_DATA = 1

# ERROR CLASSES
LLC_TAG_CORRECTED = 8
LLC_TAG_UNCORRECTED = 9
LLC_DATA_CORRECTED = 10
LLC_DATA_UNCORRECTED = 11
LLC_CLASSES = (LLC_TAG_CORRECTED, LLC_TAG_UNCORRECTED, LLC_DATA_CORRECTED, LLC_DATA_UNCORRECTED)

ALL_BASE = 0
ALL_LIMIT = (1 << 40) - 1


def irq_bit(error_class):
    return 1 << (error_class + 1)


def line_range(lines):
    """The 4 KiB pages that hold every listed line, as a byte range for RWZ_MAINT_BASE and LIMIT."""
    low = min(lines) * LINE_BYTES
    high = max(lines) * LINE_BYTES
    return low & ~0xFFF, high | 0xFFF


def hold(channel, held):
    if held:
        channel.set_pause_generator(itertools.repeat(True))
    else:
        # clearing the generator leaves the channel paused
        channel.clear_pause_generator()
        channel.pause = False


class PortLog:
    """AW and B handshakes on both memory ports, by line, sampled with the bench's other monitors."""

    def __init__(self, bench):
        self.aw = []
        self.b = []
        self.open = [{}, {}]
        dut = bench.dut
        self.signals = [{name: getattr(dut, f"mem{bank}_{name}")
                         for name in ("awvalid", "awready", "awid", "awaddr", "bvalid", "bready", "bid")}
                        for bank in (0, 1)]
        bench.monitors.append(self)

    def sample(self, cycle):
        for bank, signal in enumerate(self.signals):
            if _u(signal["bvalid"]) and _u(signal["bready"]):
                self.b.append((cycle, bank, self.open[bank].pop(_u(signal["bid"]), None)))
            if _u(signal["awvalid"]) and _u(signal["awready"]):
                line = _u(signal["awaddr"]) >> 6
                self.open[bank][_u(signal["awid"])] = line
                self.aw.append((cycle, bank, line))

    def writes(self, line, since=0, until=None):
        return [cycle for cycle, _, other in self.aw
                if other == line and cycle >= since and (until is None or cycle <= until)]

    def write_ends(self, line, since=0):
        return [cycle for cycle, _, other in self.b if other == line and cycle >= since]

    def unanswered(self, bank):
        return len(self.open[bank])


class LlcBypassBench(BypassBench):
    """A victim or clean write of a bypass line carries the whole line as the bypass port last left it, with
    the bytes of a write whose B has not yet been seen."""

    def claim_write(self, line, written, cycle):
        if line in self.image and len(written) == LINE_BYTES:
            pending = {}
            for burst in self.write_open:
                if line in burst.lines:
                    for address, value in burst.written().items():
                        pending.setdefault(address, set()).add(value)
            if all(value == self.image_byte(address) or value in pending.get(address, ())
                   for address, value in written.items()):
                return True
        return super().claim_write(line, written, cycle)


def accept_repeated_writes(model, present):
    """With the slice a line can be written to memory again with the version memory already holds, for
    example a clean line that an owner snoop marked dirty. Data and version order are still checked."""
    original = model.memory_write

    def memory_write(line, data, cycle):
        record = model.record(line)
        if present() and record.memory_written and record.versions[record.memory_index] == data:
            record.memory_written = False
        original(line, data, cycle)

    model.memory_write = memory_write


class Slice:
    """Firmware access to the slice, the memory port log, and checks of the slice's own behaviour.

    A failed slice check is kept and the test runs on to its memory compare, so that a node without the
    slice still runs every step of the test and then fails with the whole list.
    """

    def __init__(self, bench, firmware):
        self.bench = bench
        self.fw = firmware
        self.ports = PortLog(bench)
        self.failures = []
        self.present = False
        self.refusing = set()
        accept_repeated_writes(bench.model, lambda: self.present)

    # CHECKS
    def expect(self, condition, text):
        if not condition:
            message = f"cycle {self.bench.cycle}: {text}"
            self.failures.append(message)
            self.bench.log.error("slice check failed: %s", message)
        return bool(condition)

    def raise_if_failed(self):
        self.bench.checker.raise_if_failed()
        if self.failures:
            # refused register accesses last, so that the behaviour at the ports shows first
            shown = sorted(self.failures, key=lambda text: "PSLVERR" in text)
            more = f" and {len(shown) - 10} more" if len(shown) > 10 else ""
            raise AssertionError(f"{len(shown)} slice checks failed: " + "; ".join(shown[:10]) + more)

    async def wait_for(self, condition, timeout, what):
        """A wait on the slice's own behaviour, which fails as a slice check and lets the test go on."""
        for _ in range(timeout):
            if condition():
                return True
            await self.bench.cycles(1)
        self.expect(False, f"timeout after {timeout} cycles waiting for {what}")
        return False

    async def require(self):
        build = await self.fw.read(RWZ_BUILD)
        self.present = build >> 24 == LLC_WAYS
        self.expect(build >> 24 == LLC_WAYS, f"RWZ_BUILD reads {build:#010x}, LLC_WAYS {build >> 24}, "
                                             f"expected a slice of {LLC_WAYS} ways")
        return build

    def no_read(self, record, what=""):
        found = [cycle for cycle in reads(self.bench, record.line, record.accepted) if cycle <= record.done]
        return self.expect(not found, f"{record} {what}made AR at {found}, expected an LLC hit with no AR")

    def one_read(self, record, what=""):
        found = [cycle for cycle in reads(self.bench, record.line, record.accepted) if cycle <= record.done]
        return self.expect(len(found) == 1, f"{record} {what}made {len(found)} ARs, expected one")

    def no_write(self, line, since, until=None, what=""):
        found = self.ports.writes(line, since, until)
        return self.expect(not found, f"line {line:#x} {what}written to memory at {found}, expected no AW")

    def writes(self, line, since, count, until=None, what=""):
        found = self.ports.writes(line, since, until)
        return self.expect(len(found) == count, f"line {line:#x} {what}written to memory at {found}, "
                                                f"expected {count} AW")

    # REGISTERS
    async def read(self, offset):
        data, slverr = await self.fw.access(False, offset)
        self.refused(slverr, offset, "read")
        return data

    async def write(self, offset, value):
        _, slverr = await self.fw.access(True, offset, value)
        self.refused(slverr, offset, f"write of {value:#x}")

    def refused(self, slverr, offset, what):
        # one failure per register, so that a node without the slice lists its other failures too
        if slverr and offset not in self.refusing:
            self.refusing.add(offset)
            self.expect(False, f"LLC register {offset:#05x} answered PSLVERR to a {what}")

    async def alloc_disable(self, disabled):
        await self.write(RWZ_LLC_CTRL, ALLOC_DIS if disabled else 0)
        # a request looked up under the new value has its REQ transfer two or more cycles after the write
        await self.bench.cycles(3)

    async def counts(self):
        result = {}
        for bank in (0, 1):
            result[("hit", bank)] = await self.read(RWZ_LLC_HIT + 4 * bank)
            result[("miss", bank)] = await self.read(RWZ_LLC_MISS + 4 * bank)
            result[("dirty", bank)] = await self.read(RWZ_LLC_DIRTY_EVICT + 4 * bank)
        for error_class in LLC_CLASSES:
            result[error_class] = await self.read(RWZ_LLC_CNT + 4 * (error_class - 8))
        result[7] = await self.fw.read(RWZ_CNT + 4 * 7)
        result[4] = await self.fw.read(RWZ_CNT + 4 * 4)
        return result

    async def clear_counts(self):
        for bank in (0, 1):
            for offset in (RWZ_LLC_HIT, RWZ_LLC_MISS, RWZ_LLC_DIRTY_EVICT):
                await self.write(offset + 4 * bank, 0)
        for error_class in LLC_CLASSES:
            await self.write(RWZ_LLC_CNT + 4 * (error_class - 8), 0)
        await self.write(RWZ_LLC_ERR_INFO, 1)
        await self.fw.write(RWZ_IRQ_STATUS, sum(irq_bit(c) for c in LLC_CLASSES))

    async def captured(self):
        info = await self.read(RWZ_LLC_ERR_INFO)
        address = await self.read(RWZ_LLC_ERR_ADDR_LO) | (await self.read(RWZ_LLC_ERR_ADDR_HI) & 0xFF) << 32
        return {"valid": info & 1, "overflow": info >> 1 & 1, "class": info >> 4 & 0xF, "bank": info >> 8 & 1,
                "way": info >> 12 & 7, "word": info >> 16 & 7, "syndrome": info >> 24 & 0xFF,
                "address": address, "info": info}

    async def inject(self, bank, array, bits, word=0):
        mask = sum(1 << bit for bit in bits)
        await self.write(RWZ_LLC_INJ_MASK_LO, mask & 0xFFFFFFFF)
        await self.write(RWZ_LLC_INJ_MASK_MID, mask >> 32 & 0xFFFFFFFF)
        await self.write(RWZ_LLC_INJ_MASK_HI, mask >> 64 & 0xFF)
        await self.write(RWZ_LLC_INJ_CTRL, 1 | (bank & 1) << 1 | (array & 1) << 2 | (word & 7) << 4)

    async def injection_used(self, timeout=2000):
        start = self.bench.cycle
        while self.bench.cycle - start < timeout:
            if not await self.read(RWZ_LLC_INJ_CTRL) & 1:
                return True
            await self.bench.cycles(8)
        self.expect(False, f"RWZ_LLC_INJ_CTRL.ARM still set {timeout} cycles after it was armed")
        await self.write(RWZ_LLC_INJ_CTRL, 0)
        return False

    # MAINTENANCE
    async def maint_word(self, op="clean", base=ALL_BASE, limit=ALL_LIMIT):
        return await self.fw.stage_maint(op, "range", base=base, limit=limit) | TARGET_LLC

    async def clean(self, op="clean", base=ALL_BASE, limit=ALL_LIMIT, timeout=60000):
        """An LLC MAINT over a range; returns (command write cycle, CMD_DONE cycle)."""
        value = await self.maint_word(op, base, limit)
        written = await self.fw.issue(value)
        try:
            done = await self.fw.wait_command(value, timeout)
        except CommandRefused as refused:
            self.expect(False, f"LLC {op} refused: {refused}")
            done = self.bench.cycle
        return written, done

    # LINE SET-UP
    async def held_clean(self, core, line):
        """Fills the line into the slice by a read miss, then gives the copy up with an Evict."""
        record = await self.bench.acquire(core, REQ_READ_SHARED, line)
        await self.bench.wait_done([self.bench.release(core, line)])
        return record

    async def held_dirty(self, core, line, value=None):
        """Fills the line, writes it in the core and writes it back, so the slice keeps it dirty."""
        bench = self.bench
        await bench.acquire(core, REQ_READ_UNIQUE, line)
        value = bench.random.getrandbits(512) if value is None else value
        bench.l1[core].write(line, value)
        await bench.wait_done([bench.release(core, line)])
        return value

    async def owned_unheld(self, core, line, write=True, opcode=REQ_READ_UNIQUE):
        """Leaves the line owned by one core, in M when written, while the slice does not hold it."""
        await self.alloc_disable(True)
        record = await self.bench.acquire(core, opcode, line)
        await self.alloc_disable(False)
        if write:
            self.bench.l1[core].write(line)
        return record

    def expect_error_on(self, line):
        """The L1 models and the model then want err on both beats of every response for the line. Without
        the slice the line is left off, so that the missing flag fails as a slice check of the test itself."""
        if self.present:
            self.bench.error_lines.add(line)

    def hold_reads(self, bank, held):
        hold(self.bench.mems[bank].read_if.r_channel, held)

    def hold_write_answers(self, bank, held):
        hold(self.bench.mems[bank].write_if.b_channel, held)

    def hold_write_data(self, bank, held):
        hold(self.bench.mems[bank].write_if.w_channel, held)

    async def pin_fills(self, bank, set_index, tags, cores):
        """Misses into one set with R held back, so each fill keeps its way pinned until R is let go."""
        bench = self.bench
        self.hold_reads(bank, True)
        records = [bench.request(core, REQ_READ_SHARED, make_line(bank, set_index, tag))
                   for core, tag in zip(itertools.cycle(cores), tags)]
        await bench.wait_until(lambda: all(r.accepted >= 0 and reads(bench, r.line, r.accepted) for r in records),
                               3000, "the ARs of the pinning fills")
        return records

    async def evict_through_pins(self, victim, trigger_core, dirty=True, pin_cores=range(8, 15),
                                 tags=range(0x40, 0x48)):
        """Pins the seven other ways of the victim's set with fills held at R, then misses once more, so the
        allocation can only take the victim's way. Returns the cycle before the evicting miss."""
        bench = self.bench
        bank, set_index = line_bank(victim), line_set(victim)
        tags = list(tags)
        fills = await self.pin_fills(bank, set_index, tags[:7], pin_cores)
        begin = bench.cycle
        evicting = bench.request(trigger_core, REQ_READ_SHARED, make_line(bank, set_index, tags[7]))
        await bench.wait_until(lambda: evicting.accepted >= 0 and reads(bench, evicting.line, evicting.accepted),
                               1000, "the AR of the evicting miss")
        if dirty:
            await self.wait_for(lambda: self.ports.writes(victim, begin), 1000,
                                f"the victim write of line {victim:#x}")
        else:
            await bench.cycles(40)
        self.hold_reads(bank, False)
        await bench.wait_done(fills + [evicting])
        await bench.cycles(bench.latency + 40)
        return begin

    # END OF TEST
    async def finish(self, skip=(), timeout=30000, image_lines=None):
        """Stops traffic, writes every L1 line back, cleans the slice and compares memory with the model."""
        bench = self.bench
        for l1 in bench.l1:
            l1.config.p_request = 0.0
            l1.config.p_access = 0.0
            l1.config.p_release = 0.0
            l1.snp_block = False
            l1.rsp_block = False
        for bank in (0, 1):
            for channel in bench.mems[bank].channels():
                hold(channel, False)
        await bench.drain(timeout)
        for l1 in bench.l1:
            l1.config.capacity = 0
        await bench.wait_until(lambda: bench.idle() and not any(l1.lines for l1 in bench.l1), timeout,
                               "every L1 model to write back its lines")
        if isinstance(bench, BypassBench):
            await bench.wait_bypass_idle(timeout)
        await self.clean("clean")
        await bench.cycles(bench.latency + 40)
        bench.invariants.periodic(bench.cycle)
        bench.model.final_check(lambda line: bench.mems[line_bank(line)].read_line(line), bench.cycle,
                                {line: True for line in skip})
        if isinstance(bench, BypassBench):
            bench.check_image(image_lines)
        bench.log.info("finished at cycle %d: %s %s", bench.cycle, bench.model.stats, bench.port_stats)
        self.raise_if_failed()


async def start_slice(dut, lines=(), config=None, latency=80, **fields):
    bench, firmware = await start_with_firmware(dut, lines, config, latency, **fields)
    llc = Slice(bench, firmware)
    await llc.require()
    return bench, llc


async def start_slice_bypass(dut, lines=(), config=None, latency=80):
    bench = await start_bench(LlcBypassBench(dut, seed=seed(), l1_config=config or L1Config(), latency=latency,
                                             lines=lines))
    llc = Slice(bench, bench.driver)
    await llc.require()
    return bench, llc


def note_bypass_write(bench, line):
    """Data reaches the node at a bypass write's B, so the line's next value for the cores is the image."""
    record = bench.model.record(line)
    record.versions.append(bench.image_line(line))
