import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from common import allocation_off, expect, seed, start_bench, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.bypass import DECERR, INCR, BypassBench, make_burst
from env.channels import (
    REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_RESERVED, RSP_COMP_E, RSP_NAMES, SrspBeat, make_line,
)
from env.firmware import (
    ERR_BYPASS_DECODE, ERR_COMMAND, ERR_DOMAIN, ERR_ECC_CORRECTED, ERR_ECC_UNCORRECTED, ERR_MEM_READ,
    ERR_MEM_WRITE, ERR_NAMES, ERR_PROTOCOL, IRQ_ENABLE_RESET, OP_MAINT, RWZ_CNT, RWZ_ERR_INFO, RWZ_IRQ_ENABLE,
    RWZ_IRQ_STATUS, RWZ_RCFG_CMD, RWZ_STATUS, command_word, decode_status,
)
from env.l1_model import L1Config
from test_bypass import OUTSIDE
from test_review import GreedyReleaser

GREEDY = 6
OUT_OF_DOMAIN = 3


# APB ACCESS AT A CHOSEN CYCLE
class ApbProbe:
    """APB transfers placed at chosen access cycles. The firmware driver leaves idle cycles between transfers,
    and even back-to-back reads sample only every second cycle, so the probe takes the driver's lock and drives
    PSEL and PENABLE itself."""

    def __init__(self, bench, firmware):
        self.bench = bench
        self.dut = bench.dut
        self.firmware = firmware
        self.lag = 0

    async def _edge(self):
        # the bench loop counts the cycle at the falling edge, so drive just after it
        await FallingEdge(self.dut.clk)
        await Timer(1, "ns")

    def _idle(self):
        dut = self.dut
        dut.apb_psel.value = 0
        dut.apb_penable.value = 0
        dut.apb_pwrite.value = 0
        dut.apb_pstrb.value = 0

    async def _transfer(self, write, offset, value):
        dut = self.dut
        dut.apb_paddr.value = offset
        dut.apb_pwrite.value = int(write)
        dut.apb_pwdata.value = value & 0xFFFFFFFF if write else 0
        dut.apb_pstrb.value = 0xF if write else 0
        dut.apb_psel.value = 1
        dut.apb_penable.value = 0
        await self._edge()
        access = self.bench.cycle
        dut.apb_penable.value = 1
        await ReadOnly()
        ready = int(dut.apb_pready.value)
        data = 0 if write else int(dut.apb_prdata.value)
        slverr = int(dut.apb_pslverr.value)
        await self._edge()
        self._idle()
        expect(ready, f"APB transfer to {offset:#05x} with access cycle {access} had PREADY low")
        return access, data, slverr

    async def _reach(self, cycle):
        if self.bench.cycle > cycle:
            raise AssertionError(f"APB setup for cycle {cycle} asked in cycle {self.bench.cycle}")
        while self.bench.cycle < cycle:
            await self._edge()

    async def at(self, cycle, offset, write=False, value=0):
        """One transfer whose access cycle is the cycle given; returns (data, PSLVERR)."""
        async with self.firmware.lock:
            await self._edge()
            await self._reach(cycle - 1)
            access, data, slverr = await self._transfer(write, offset, value)
        expect(access == cycle, f"APB access in cycle {access}, wanted {cycle}")
        return data, slverr

    async def write_then_read(self, write_cycle, offset, value, read_offset, read_delay):
        """A write whose access cycle is write_cycle and a read whose access cycle is read_delay later."""
        async with self.firmware.lock:
            await self._edge()
            await self._reach(write_cycle - 1)
            access, _, slverr = await self._transfer(True, offset, value)
            expect(access == write_cycle, f"APB write access in cycle {access}, wanted {write_cycle}")
            await self._reach(write_cycle + read_delay - 1)
            seen, data, _ = await self._transfer(False, read_offset, 0)
            expect(seen == write_cycle + read_delay, f"APB read access in cycle {seen}, wanted "
                                                     f"{write_cycle + read_delay}")
        return slverr, data

    async def poll(self, offset, start, done, reads=64):
        """Back-to-back reads from the access cycle start until done(data); returns [(access cycle, data)]."""
        found = []
        async with self.firmware.lock:
            await self._edge()
            await self._reach(start - 1)
            for _ in range(reads):
                access, data, _ = await self._transfer(False, offset, 0)
                found.append((access, data))
                if done(data):
                    break
        return found


# PORT EVENTS THAT THE BENCH DOES NOT KEEP
async def watch_ports(bench, seen):
    """Cycles of memory B transfers with their response, and of bypass W and R transfers."""
    dut = bench.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        cycle = bench.cycle
        for bank in (0, 1):
            if int(getattr(dut, f"mem{bank}_bvalid").value) and int(getattr(dut, f"mem{bank}_bready").value):
                seen["b"].append((cycle, bank, int(getattr(dut, f"mem{bank}_bresp").value)))
        if int(dut.byp_wvalid.value) and int(dut.byp_wready.value):
            seen["byp_w"].append(cycle)
        if int(dut.byp_rvalid.value) and int(dut.byp_rready.value):
            seen["byp_r"].append(cycle)


def stamp_answers(l1):
    """Notes on each snoop answer the cycle of its first transfer."""
    fire = l1.srsp_fire

    def stamped(cycle):
        l1.srsp_queue[0][2].setdefault("first", cycle)
        return fire(cycle)
    l1.srsp_fire = stamped


def reserved_stray(l1, kind, tag, cycle):
    """Queues a one-transfer answer of a reserved kind under a tag for which the core owes no answer."""
    answer = {"kind": kind, "dirty": 0, "tag": tag, "line": None, "data": 0, "opcode": None, "cycle": cycle,
              "stray": True}
    l1.srsp_queue.append((cycle, SrspBeat(kind, 0, tag, 1, 0), answer))
    return answer


def shows(offset, data, error_class, count):
    if offset == RWZ_ERR_INFO:
        return bool(data & 1) and (data >> 4 & 7) == error_class
    if offset == RWZ_IRQ_STATUS:
        return bool(data >> error_class & 1)
    return data >= count


def register_label(offset, error_class):
    return {RWZ_ERR_INFO: "RWZ_ERR_INFO", RWZ_IRQ_STATUS: "RWZ_IRQ_STATUS"}.get(
        offset, f"RWZ_CNT_{ERR_NAMES[error_class]}")


# ERROR SOURCES
class Sources:
    """Each source makes one error on an idle node and returns (first cycle the spec gives, anchor text) as
    soon as the port event that the figure counts from has been seen."""

    def __init__(self, bench, firmware):
        self.bench = bench
        self.firmware = firmware
        self.serial = 0
        self.after = []                # records to finish before the next instance
        self.cleanup = None
        self.unblock = None
        self.read_record = None

    def fresh(self, bank=None):
        self.serial += 1
        bank = self.serial & 1 if bank is None else bank
        return make_line(bank, 0x200 + 5 * self.serial % 0x1F0, 0xA00 + self.serial)

    def fresh_set(self):
        self.serial += 1
        bank = self.serial & 1
        set_index = 0x010 + 7 * self.serial % 0x1E0
        return [make_line(bank, set_index, 0xB00 + 2 * self.serial + index) for index in range(2)]

    async def accepted(self, record, delay, what):
        bench = self.bench
        await bench.wait_until(lambda: record.accepted >= 0, 400, f"the REQ transfer of {record}")
        self.after.append(record)
        return record.accepted + delay, f"{what}: REQ transfer {record.accepted} + {delay}"

    async def settle(self):
        bench = self.bench
        await bench.wait_done(self.after, 4000)
        self.after = []
        await bench.cycles(8)

    # lookups
    async def reserved_opcode(self):
        return await self.accepted(self.bench.request(1, REQ_RESERVED, self.fresh()), 7, "reserved REQ opcode")

    async def read_shared_own_bit(self):
        address = self.fresh()
        await self.bench.acquire(2, REQ_READ_SHARED, address)
        return await self.accepted(self.bench.request(2, REQ_READ_SHARED, address), 7, "ReadShared, own bit set")

    async def read_unique_own_bit(self):
        address = self.fresh()
        await self.bench.acquire(2, REQ_READ_SHARED, address)
        return await self.accepted(self.bench.request(2, REQ_READ_UNIQUE, address), 7, "ReadUnique, own bit set")

    async def domain_violation(self, strict):
        bench = self.bench
        address = self.fresh()
        await bench.acquire(OUT_OF_DOMAIN, REQ_READ_UNIQUE, address)
        result = await self.accepted(bench.request(4, REQ_READ_SHARED, address), 7,
                                     f"domain violation, strict={strict}")
        if not strict:
            bench.model.mark_incoherent(address)
        return result

    async def tag_error(self, bits):
        bench = self.bench
        written, found = self.fresh_set()
        await self.firmware.inject(written & 1, bits)
        await bench.acquire(5, REQ_READ_UNIQUE, written)
        if len(bits) > 1:
            bench.model.mark_incoherent(written)
        name = "corrected" if len(bits) == 1 else "uncorrected"
        return await self.accepted(bench.request(7, REQ_READ_SHARED, found), 7, f"{name} tag error")

    async def corrected(self):
        return await self.tag_error([3])

    async def uncorrected(self):
        return await self.tag_error([3, 20])

    # core ports
    async def reserved_kind(self):
        bench = self.bench
        address = self.fresh()
        for core in (8, 9):
            await bench.acquire(core, REQ_READ_SHARED, address)
        sharer = bench.l1[8]
        sharer.config.no_copy_kinds = (5 + self.serial % 3,)
        record = bench.request(9, REQ_CLEAN_UNIQUE, address)
        self.after.append(record)

        def answered():
            return [cycle for cycle, kind, core, answer in bench.events
                    if kind == "srsp" and core == 8 and answer["line"] == address and answer["kind"] > 4]
        await bench.wait_until(answered, 600, f"core 8's reserved answer for line {address:#x}")
        sharer.config.no_copy_kinds = ()
        cycle = answered()[0]
        return cycle + 4, f"reserved SRSP kind: SRSP transfer {cycle} + 4"

    async def stray_answer(self):
        bench = self.bench
        bench.l1[10].stray_answer(0x41, bench.cycle)
        answer = bench.l1[10].srsp_queue[-1][2]
        await bench.wait_until(lambda: "first" in answer, 200, "core 10's stray answer to be taken")
        return answer["first"] + 5, f"unexpected answer: SRSP transfer {answer['first']} + 5"

    async def release_past_limit(self):
        bench = self.bench
        releaser = bench.l1[GREEDY]
        lines = [self.fresh(bank) for bank in (0, 1, 0, 1, 0)]
        await bench.wait_done([bench.request(GREEDY, REQ_READ_SHARED, address) for address in lines])
        releaser.rsp_block = True
        first = [releaser.release(address, bench.cycle) for address in lines[:4]]
        await bench.wait_until(lambda: all(record.accepted >= 0 for record in first), 600,
                               "four releases to be taken")
        await bench.cycles(20)
        fifth = releaser.release(lines[4], bench.cycle)
        await bench.wait_until(lambda: fifth.accepted >= 0, 600, "the fifth release to be taken")
        self.after += first + [fifth]
        self.unblock = releaser
        return fifth.accepted + 5, f"release past the limit: REL transfer {fifth.accepted} + 5"

    # memory ports
    async def read_error(self):
        bench = self.bench
        address = self.fresh()
        memory = bench.mems[address & 1]
        memory.read_if.error_lines.add(address)
        bench.error_lines.add(address)
        record = bench.request(11, REQ_READ_SHARED, address)
        mark = bench.cycle
        await bench.wait_until(lambda: bench.r_last.get(address, -1) >= mark, 400,
                               f"the last R beat of line {address:#x}")
        self.after.append(record)
        self.read_record = record
        self.cleanup = lambda: (memory.read_if.error_lines.discard(address), bench.error_lines.discard(address))
        last = bench.r_last[address]
        return last + 5, f"memory read error: last R transfer {last} + 5"

    async def write_error(self):
        bench = self.bench
        address = self.fresh()
        memory = bench.mems[address & 1]
        memory.write_if.error_lines.add(address)
        # a WriteBack that hits or allocates stays in the slice and makes no B, so allocation is disabled
        await allocation_off(bench)
        await bench.acquire(12, REQ_READ_UNIQUE, address)
        bench.l1[12].write(address)
        mark = bench.cycle
        self.after.append(bench.release(12, address))

        def failed():
            return [cycle for cycle, bank, resp in bench.port_events["b"] if cycle >= mark and bank == address & 1
                    and resp]
        await bench.wait_until(failed, 600, f"the failing B of line {address:#x}")
        self.cleanup = lambda: memory.write_if.error_lines.discard(address)
        cycle = failed()[0]
        return cycle + 4, f"memory write error: B transfer {cycle} + 4"


REGISTER_CHECKS = ((RWZ_CNT, 0), (RWZ_ERR_INFO, 0), (RWZ_IRQ_STATUS, 0), (RWZ_CNT, -1))


def irq_rise(bench, since):
    rises = [cycle for cycle in bench.irq_rises if cycle > since]
    return rises[0] if rises else None


async def read_lag(bench, probe, firmware, sources):
    """Cycles from the rise of node_irq to the access cycle of the first read of RWZ_IRQ_STATUS that shows the
    cause. node_irq follows RWZ_IRQ_STATUS in the same cycle, but the specification does not say which cycle
    an APB read samples, so the lag is measured: back-to-back reads, the second run one cycle later."""
    lower, upper = -100, 100
    for phase in (0, 1):
        await firmware.clear_errors()
        mark = bench.cycle
        poller = cocotb.start_soon(probe.poll(RWZ_IRQ_STATUS, bench.cycle + 4 + phase, lambda data: data & 0xFF))
        await bench.cycles(8)
        record = bench.request(1, REQ_RESERVED, sources.fresh())
        found = await poller
        await bench.wait_done([record])
        rise = irq_rise(bench, mark)
        expect(rise is not None, f"node_irq did not rise for {record} with every error cause enabled")
        quiet = [cycle for cycle, data in found if not data & 0xFF]
        shown = [cycle for cycle, data in found if data & 0xFF]
        expect(quiet and shown, f"reads of RWZ_IRQ_STATUS around {record}: {found}")
        lower = max(lower, quiet[-1] + 1 - rise)
        upper = min(upper, shown[0] - rise)
    expect(lower == upper, f"the first read of RWZ_IRQ_STATUS that shows an error comes {lower} to {upper} cycles "
                           "after node_irq rises, the two runs did not pin it")
    expect(upper >= 0, f"a read of RWZ_IRQ_STATUS showed an error {-upper} cycles before node_irq rose")
    await firmware.clear_errors()
    return upper


def judge(bench, report, anchor, bound, mark, offset, shift, data, error_class):
    """node_irq gives the first cycle exactly. A read at that cycle plus the read lag must show the error in
    the counter and the capture as well as in RWZ_IRQ_STATUS, since all three show it from the same cycle."""
    rise = irq_rise(bench, mark)
    expect(rise is not None, f"{anchor}: node_irq did not rise")
    expect(rise <= bound, f"{anchor} = cycle {bound}: node_irq rose at cycle {rise}, {rise - bound} late")
    seen = shows(offset, data, error_class, 1)
    label = register_label(offset, error_class)
    if shift == 0:
        expect(seen, f"{anchor} = cycle {bound}: {label} read {data:#x} in the read that samples that cycle, "
                     "the error is not shown there although RWZ_IRQ_STATUS shows it")
        report.setdefault(anchor.split(":")[0], set()).add(f"node_irq at figure {rise - bound:+d}")
    else:
        report.setdefault(anchor.split(":")[0], set()).add(
            f"{label} {'already' if seen else 'not'} shown one cycle earlier")


async def measure(bench, probe, firmware, sources, source, error_class, report):
    """Makes the error once per register check and reads that register at the figure's cycle plus the read lag,
    or one cycle earlier."""
    for offset, shift in REGISTER_CHECKS:
        await firmware.clear_errors()
        sources.cleanup = None
        sources.unblock = None
        register = RWZ_CNT + 4 * error_class if offset == RWZ_CNT else offset
        mark = bench.cycle
        bound, anchor = await source()
        data, _ = await probe.at(bound + probe.lag + shift, register)
        if sources.unblock is not None:
            sources.unblock.rsp_block = False
        await sources.settle()
        if sources.cleanup is not None:
            sources.cleanup()
        judge(bench, report, anchor, bound, mark, offset, shift, data, error_class)
        if source == sources.read_error:
            record = sources.read_record
            expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
            expect(record.first_beat >= bound, f"the response carrying err for {record} began at cycle "
                                               f"{record.first_beat}, before the error is shown in cycle {bound}")
    await firmware.clear_errors()


async def refused_while_busy(bench, probe, firmware, report):
    """A MAINT keeps BUSY set while command writes with each OP are refused."""
    error_class = ERR_COMMAND
    page = 0x8_8000_0000
    maint = await firmware.stage_maint("clean", "range", base=page, limit=page + 0xFFF)
    await firmware.issue(maint)
    for index, (offset, shift) in enumerate(REGISTER_CHECKS):
        await firmware.clear_errors()
        register = RWZ_CNT + 4 * error_class if offset == RWZ_CNT else offset
        mark = bench.cycle
        written = bench.cycle + 4
        refused = command_word((index + 2) % 4)
        slverr, data = await probe.write_then_read(written, RWZ_RCFG_CMD, refused, register, 3 + probe.lag + shift)
        busy = await firmware.read(RWZ_STATUS) & 1
        expect(busy, f"the MAINT had ended before the refused write of cycle {written}")
        expect(slverr, f"RWZ_RCFG_CMD {refused:#x} written while BUSY at cycle {written} did not answer PSLVERR")
        judge(bench, report, f"command write while BUSY: access cycle {written} + 3", written + 3, mark, offset,
              shift, data, error_class)
    await firmware.clear_errors()
    await firmware.wait_command(maint, 20000)


async def refused_for_arguments(bench, probe, firmware, report):
    error_class = ERR_COMMAND
    bad = command_word(OP_MAINT, maint_op=1, scope=3)
    for offset, shift in REGISTER_CHECKS:
        await firmware.clear_errors()
        await firmware.wait_idle()
        register = RWZ_CNT + 4 * error_class if offset == RWZ_CNT else offset
        mark = bench.cycle
        written = bench.cycle + 4
        slverr, data = await probe.write_then_read(written, RWZ_RCFG_CMD, bad, register, 5 + probe.lag + shift)
        expect(not slverr, f"RWZ_RCFG_CMD {bad:#x} with SCOPE 3 answered PSLVERR at cycle {written}")
        await bench.cycles(10)
        judge(bench, report, f"command refused for SCOPE 3: access cycle {written} + 5", written + 5, mark, offset,
              shift, data, error_class)
    await firmware.clear_errors()


async def bypass_decode_error(bench, firmware, write, report):
    """A burst outside every window. Its decode is not seen at the ports, but W beats are taken only after
    it and its zero R data follows it, so the first W or R transfer less one bounds the decode cycle, and the
    error must show by two cycles after that transfer. node_irq gives the cycle."""
    rng = random.Random(seed() * 17 + write)
    error_class = ERR_BYPASS_DECODE
    transfers = bench.port_events["byp_w" if write else "byp_r"]
    for index in range(2):
        await firmware.clear_errors()
        mark = bench.cycle
        burst = make_burst(rng, write, OUTSIDE + 0x1000 * index + (0x40 if write else 0x80), 1, 5, INCR)
        burst.expect_resp = DECERR
        await bench.run_burst(burst)
        await bench.cycles(10)
        first = min(cycle for cycle in transfers if cycle > mark)
        kind = "W" if write else "R"
        anchor = f"bypass {'write' if write else 'read'} outside the windows: first {kind} transfer {first} + 2"
        data = await firmware.read(RWZ_CNT + 4 * error_class)
        expect(data == 1, f"{anchor}: RWZ_CNT_BYP_DECERR reads {data} after {burst}")
        judge(bench, report, anchor, first + 2, mark, RWZ_CNT, 0, data, error_class)
    await firmware.clear_errors()


@cocotb.test()
@top_test
@watchdog(150000)
async def test_spec_error_latency(dut):
    """Every error source that the ports can produce, each on an idle node with every error cause enabled,
    so node_irq rises in the first cycle that RWZ_IRQ_STATUS shows the error. That cycle must not be later
    than the figure of the counting table. The counter and the capture must show the error in the same
    cycle, which a read placed at that cycle plus the measured read lag checks, once for each register. A
    read one cycle earlier is logged."""
    bench = BypassBench(dut, seed=seed(), l1_config=L1Config(), latency=80)
    releaser = GreedyReleaser(GREEDY, bench.model, bench.checker, L1Config(), seed())
    releaser.error_lines = bench.error_lines
    bench.l1[GREEDY] = releaser
    await start_bench(bench)
    firmware = bench.driver
    bench.port_events = {"b": [], "byp_w": [], "byp_r": []}
    watcher = cocotb.start_soon(watch_ports(bench, bench.port_events))
    stamp_answers(bench.l1[10])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    probe = ApbProbe(bench, firmware)
    sources = Sources(bench, firmware)
    report = {}

    # domain 1 holds the out-of-domain owner
    await firmware.domain_move(OUT_OF_DOMAIN, 1)
    await firmware.write(RWZ_IRQ_ENABLE, 0xFF)
    probe.lag = await read_lag(bench, probe, firmware, sources)
    bench.log.info("a read of RWZ_IRQ_STATUS first shows a cause %d cycles after node_irq rises", probe.lag)

    for source, error_class in ((sources.reserved_opcode, ERR_PROTOCOL),
                                (sources.read_shared_own_bit, ERR_PROTOCOL),
                                (sources.read_unique_own_bit, ERR_PROTOCOL),
                                (sources.reserved_kind, ERR_PROTOCOL),
                                (sources.stray_answer, ERR_PROTOCOL),
                                (sources.release_past_limit, ERR_PROTOCOL),
                                (sources.corrected, ERR_ECC_CORRECTED),
                                (sources.uncorrected, ERR_ECC_UNCORRECTED),
                                (sources.read_error, ERR_MEM_READ),
                                (sources.write_error, ERR_MEM_WRITE)):
        await measure(bench, probe, firmware, sources, source, error_class, report)
    for strict in (0, 1):
        await firmware.mode(strict)
        await measure(bench, probe, firmware, sources, lambda: sources.domain_violation(strict), ERR_DOMAIN,
                      report)
    await firmware.mode(0)

    await refused_while_busy(bench, probe, firmware, report)
    await refused_for_arguments(bench, probe, firmware, report)
    for write in (True, False):
        await bypass_decode_error(bench, firmware, write, report)
    for source, notes in report.items():
        bench.log.info("error latency: %s: %s", source, ", ".join(sorted(notes)))
    await firmware.write(RWZ_IRQ_ENABLE, IRQ_ENABLE_RESET)
    watcher.cancel()
    await bench.finish()


# AN UNEXPECTED ANSWER OF A RESERVED KIND
@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_unexpected_reserved_answer(dut):
    """A core that holds no line sends snoop answers of the reserved kinds 5 to 7 while thirteen other cores
    run random traffic, one of them under the tag of a snoop that waits for another core's answer. Each
    answer is a reserved kind and expected by no entry, so it counts as two protocol errors. Nothing else may
    change: no other counter moves, the waiting snoop still waits for its own answer, the sender is never
    snooped, and the traffic completes with memory matching the model."""
    sender, requester, sharer = 14, 13, 15
    rng = random.Random(seed() * 13 + 5)
    pool = [make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 1 << 12)) for _ in range(160)]
    pool += [make_line(index & 1, 0x3E0, 0x20 + index) for index in range(20)]
    config = L1Config(lines=pool, capacity=40, p_unique=0.4, p_clean_unique=0.3, p_access=0.3)
    bench, firmware = await start_with_firmware(dut, lines=pool, config=config)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    for core in range(16):
        traffic = core < requester
        bench.l1[core].config.p_request = 0.1 if traffic else 0.0
        bench.l1[core].config.p_release = 0.02 if traffic else 0.0
        bench.l1[core].config.p_access = 0.3 if traffic else 0.0
    stamp_answers(bench.l1[sender])
    await bench.cycles(400)
    await firmware.clear_errors()
    status = await firmware.read(RWZ_STATUS)

    # one answer at a time, both banks, each kind
    expected = 0
    for index, kind in enumerate((5, 6, 7, 5, 6, 7)):
        tag = (index & 1) << 6 | (9 * index + 3) & 0x3F
        answer = reserved_stray(bench.l1[sender], kind, tag, bench.cycle)
        await bench.wait_until(lambda: "first" in answer, 200, f"core {sender}'s answer of kind {kind}")
        await bench.cycles(30)
        expected += 2
        counts = await firmware.counters()
        expect(counts[ERR_PROTOCOL] == expected,
               f"RWZ_CNT_PROTOCOL {counts[ERR_PROTOCOL]} after {index + 1} unexpected answers of reserved kinds "
               f"(the last of kind {kind}, tag {tag:#x}, taken at cycle {answer['first']}), expected {expected}")
        if index == 0:
            state = decode_status(0, await firmware.read(RWZ_ERR_INFO), 0)
            expect(state["error_valid"] and state["error_class"] == ERR_PROTOCOL and state["error_core"] == sender
                   and state["error_bank"] == tag >> 6,
                   f"capture {state}, expected a protocol error of core {sender} in bank {tag >> 6}")

    # under the tag of a live snoop of another core, whose answer is held
    address = make_line(1, 0x3F1, 0x7E0)
    for core in (sharer, requester):
        await bench.acquire(core, REQ_READ_SHARED, address)
    bench.l1[sharer].config.srsp_delay = (200, 200)
    mark = bench.cycle
    record = bench.request(requester, REQ_CLEAN_UNIQUE, address)
    await bench.wait_until(lambda: bench.snoops_to(sharer, mark, address), 400, f"the snoop of core {sharer}")
    live = bench.snoops_to(sharer, mark, address)[0][1].tag
    answer = reserved_stray(bench.l1[sender], 6, live, bench.cycle)
    await bench.wait_until(lambda: "first" in answer, 200, f"core {sender}'s answer under tag {live:#x}")
    await bench.cycles(30)
    expected += 2
    counts = await firmware.counters()
    expect(counts[ERR_PROTOCOL] == expected,
           f"RWZ_CNT_PROTOCOL {counts[ERR_PROTOCOL]} after an answer of kind 6 from core {sender} under tag {live:#x} "
           f"of a snoop of core {sharer}, expected {expected}")
    expect(record.done < 0, f"{record} completed at {record.done} on core {sender}'s answer under its tag")
    await bench.wait_done([record], 600)
    held = [cycle for cycle, kind, core, item in bench.events
            if kind == "srsp" and core == sharer and item.get("line") == address and cycle >= mark]
    expect(held and record.first_beat > held[0] and record.rsp_opcode == RSP_COMP_E,
           f"{record} answered {RSP_NAMES.get(record.rsp_opcode)} at {record.first_beat}, core {sharer} answered at "
           f"{held}, expected CompE after it")
    bench.l1[sharer].config.srsp_delay = (0, 0)

    # a burst from the one core, with a plain stray answer among them
    answers = [reserved_stray(bench.l1[sender], 5 + index % 3, (index & 1) << 6 | (5 * index + 1) & 0x3F,
                              bench.cycle) for index in range(8)]
    bench.l1[sender].stray_answer(0x22, bench.cycle)
    answers.append(bench.l1[sender].srsp_queue[-1][2])
    answers += [reserved_stray(bench.l1[sender], 7, 0x45, bench.cycle)]
    await bench.wait_until(lambda: all("first" in answer for answer in answers), 400,
                           f"core {sender}'s burst of answers")
    await bench.cycles(40)
    expected += 2 * (len(answers) - 1) + 1
    counts = await firmware.counters()
    taken = [answer["first"] for answer in answers]
    expect(counts[ERR_PROTOCOL] == expected,
           f"RWZ_CNT_PROTOCOL {counts[ERR_PROTOCOL]} after a burst of {len(answers) - 1} unexpected answers of "
           f"reserved kinds and one stray NO_COPY taken in cycles {min(taken)} to {max(taken)}, expected {expected}")

    # the traffic goes on untouched
    await bench.cycles(600)
    counts = await firmware.counters()
    others = {ERR_NAMES[cls]: count for cls, count in enumerate(counts) if cls != ERR_PROTOCOL and count}
    expect(not others, f"counters of other classes moved: {others}")
    expect(counts[ERR_PROTOCOL] == expected, f"RWZ_CNT_PROTOCOL {counts[ERR_PROTOCOL]} once the traffic ran on, "
                                             f"expected {expected}")
    expect(await firmware.read(RWZ_STATUS) == status, "RWZ_STATUS changed")
    expect(not bench.snoops_to(sender), f"core {sender} holds no line but was snooped: {bench.snoops_to(sender)[:3]}")
    served = sum(1 for _, kind, core, _ in bench.events if kind == "rsp" and core < requester)
    expect(served > 100, f"only {served} responses to the traffic cores")
    bench.log.info("%d responses to the traffic cores, RWZ_CNT_PROTOCOL %d", served, counts[ERR_PROTOCOL])
    await bench.finish()


# ERRORS OF SEVERAL SOURCES IN ONE CYCLE
async def together(bench, requests, what):
    """Sends requests of different cores in one cycle; they are looked up at once in their own banks."""
    records = [bench.request(core, opcode, address) for core, opcode, address in requests]
    await bench.wait_done(records)
    accepted = {record.accepted for record in records}
    expect(len(accepted) == 1, f"{what}: REQ transfers at {[record.accepted for record in records]}, not in one "
                               "cycle, so the errors were not reported together")
    await bench.cycles(10)
    return records


async def expect_log(firmware, counts, capture, what):
    found = await firmware.counters()
    want = [counts.get(cls, 0) for cls in range(8)]
    expect(found == want, f"{what}: counters {dict(zip(ERR_NAMES, found))}, expected {dict(zip(ERR_NAMES, want))}")
    state = decode_status(0, await firmware.read(RWZ_ERR_INFO), 0)
    for field, value in capture.items():
        expect(state[field] == value, f"{what}: captured {field} {state[field]}, expected {value} ({state})")


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_errors_in_one_cycle(dut):
    """Lookups in both banks in one cycle that log errors of two classes, or of one class twice. Each error is
    counted, and the capture takes an uncorrected tag error first, then the lowest class, then bank 0, with
    OVERFLOW set for the other. A lookup that finds both a domain violation and its requester's bit set logs
    the domain violation alone."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.domain_move(OUT_OF_DOMAIN, 1)
    serial = iter(range(1, 100))

    def fresh(bank, set_index=None):
        number = next(serial)
        return make_line(bank, 0x2C0 + 3 * number if set_index is None else set_index, 0xC00 + number)

    # one class from both banks
    await firmware.clear_errors()
    await together(bench, [(1, REQ_RESERVED, fresh(1)), (2, REQ_RESERVED, fresh(0))], "reserved opcodes")
    await expect_log(firmware, {ERR_PROTOCOL: 2}, {"error_valid": 1, "error_overflow": 1,
                                                   "error_class": ERR_PROTOCOL, "error_bank": 0, "error_core": 2},
                     "reserved opcodes in both banks")

    # a corrected tag error in bank 1 beside a protocol error in bank 0
    written = fresh(1, 0x0D1)
    await firmware.inject(1, [5])
    await bench.acquire(5, REQ_READ_UNIQUE, written)
    await firmware.clear_errors()
    await together(bench, [(7, REQ_READ_SHARED, fresh(1, 0x0D1)), (1, REQ_RESERVED, fresh(0))],
                   "tag error and reserved opcode")
    await expect_log(firmware, {ERR_ECC_CORRECTED: 1, ERR_PROTOCOL: 1},
                     {"error_valid": 1, "error_overflow": 1, "error_class": ERR_ECC_CORRECTED, "error_bank": 1},
                     "corrected tag error in bank 1 and reserved opcode in bank 0")

    # an uncorrected tag error in bank 1 beside a corrected one in bank 0
    first, second = fresh(0, 0x0E2), fresh(1, 0x0E3)
    await firmware.inject(0, [9])
    await bench.acquire(5, REQ_READ_UNIQUE, first)
    await firmware.inject(1, [9, 30])
    await bench.acquire(5, REQ_READ_UNIQUE, second)
    bench.model.mark_incoherent(second)
    await firmware.clear_errors()
    await together(bench, [(7, REQ_READ_SHARED, fresh(0, 0x0E2)), (8, REQ_READ_SHARED, fresh(1, 0x0E3))],
                   "two tag errors")
    await expect_log(firmware, {ERR_ECC_CORRECTED: 1, ERR_ECC_UNCORRECTED: 1},
                     {"error_valid": 1, "error_overflow": 1, "error_class": ERR_ECC_UNCORRECTED, "error_bank": 1},
                     "corrected tag error in bank 0 and uncorrected one in bank 1")

    # a domain violation in bank 1 beside a protocol error in bank 0
    owned = fresh(1)
    await bench.acquire(OUT_OF_DOMAIN, REQ_READ_UNIQUE, owned)
    await firmware.clear_errors()
    await together(bench, [(4, REQ_READ_SHARED, owned), (1, REQ_RESERVED, fresh(0))], "violation and opcode")
    bench.model.mark_incoherent(owned)
    await expect_log(firmware, {ERR_DOMAIN: 1, ERR_PROTOCOL: 1},
                     {"error_valid": 1, "error_overflow": 1, "error_class": ERR_DOMAIN, "error_bank": 1,
                      "error_core": 4}, "domain violation in bank 1 and reserved opcode in bank 0")

    # one lookup with both a domain violation and the requester's bit set, in each mode
    for strict in (0, 1):
        await firmware.mode(strict)
        shared = fresh(strict)
        await bench.acquire(OUT_OF_DOMAIN, REQ_READ_SHARED, shared)
        await bench.acquire(4, REQ_READ_SHARED, shared)
        await firmware.clear_errors()
        await bench.acquire(4, REQ_READ_UNIQUE, shared)
        if not strict:
            bench.model.mark_incoherent(shared)
        await bench.cycles(10)
        await expect_log(firmware, {ERR_DOMAIN: 1}, {"error_valid": 1, "error_overflow": 0,
                                                     "error_class": ERR_DOMAIN, "error_core": 4},
                         f"ReadUnique of a line that the requester and an out-of-domain core share, strict={strict}")
    await firmware.mode(0)
    await bench.finish()
