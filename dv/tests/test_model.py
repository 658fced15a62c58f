import cocotb

from common import (
    allocation_off, allocation_on, describe, expect, filled_line_reads, reads, snoops, start, start_with_firmware,
    top_test,
)
from env.channels import (
    CORE_SNP, NUM_WAYS, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_NAMES, SNP_INVALID,
    SRSP_NAMES, SRSP_RELEASE_PENDING, Snp, line_set, make_line,
)
from env.firmware import ERR_PROTOCOL

# reserved back-invalidation entries per bank
BI_ENTRIES = 4

# An unloaded miss answers about 90 cycles after its REQ transfer with the 80-cycle memory, so a request that
# waits on nothing but its own lookup and read must be done well inside this.
SETTLE = 400


def offered_snoop(bench, core):
    """Snoop that the node holds on a core's SNP port while the core does not take it, else None."""
    if not (int(bench.dut.node_core_snp_valid.value) >> core) & 1:
        return None
    text = str(bench.dut.node_core_snp.value)
    low = core * CORE_SNP.width
    return Snp.from_word(int(text[len(text) - low - CORE_SNP.width:len(text) - low], 2))


def rsp_offered(bench, core):
    return bool((int(bench.dut.node_core_rsp_valid.value) >> core) & 1)


def answers(bench, core, address, since=0):
    return [(cycle, answer["kind"]) for cycle, kind, c, answer in bench.events
            if kind == "srsp" and c == core and answer["line"] == address and cycle >= since]


def answered_names(found):
    return ", ".join(f"{SRSP_NAMES[kind]}@{cycle}" for cycle, kind in found) or "none"


def victims(bench, bank, set_index, since):
    """Lines of one set that were sent SnpInvalid since a cycle, which in these tests only a BI does."""
    return {snp.line for cycle, kind, core, snp in bench.events
            if kind == "snp" and cycle >= since and snp.opcode == SNP_INVALID and snp.line & 1 == bank
            and line_set(snp.line) == set_index}


# RELEASE CROSSING AN INVALIDATION
async def owner_crossing(bench, address, relcomp_first, offset, dirty, expected_reads):
    owner, requester = bench.l1[0], bench.l1[1]
    await bench.acquire(0, REQ_READ_UNIQUE, address)
    if dirty:
        owner.write(address)
    owner.snp_block = True
    owner.rsp_block = True
    mark = bench.cycle
    record = bench.request(1, REQ_READ_UNIQUE, address)

    # the release leaves only once the requester's SnpInvalid waits at the owner, so after its lookup
    await bench.wait_until(lambda: offered_snoop(bench, 0) is not None, 200, "SnpInvalid to core 0")
    await bench.cycles(offset)
    release = bench.release(0, address)
    await bench.wait_until(lambda: rsp_offered(bench, 0), 200, "RelComp offered to core 0")

    if relcomp_first:
        # the snoop is taken before RelComp, and its answer leaves after RelComp has arrived
        owner.config.srsp_delay = (40, 40)
        owner.snp_block = False
        await bench.cycles(2)
        owner.rsp_block = False
        await bench.wait_done([release, record], SETTLE)
    else:
        owner.snp_block = False
        await bench.wait_until(lambda: answers(bench, 0, address, mark), 100, "core 0's snoop answer")
        # nothing is left for the request to wait on, so it must finish while RelComp is still held
        await bench.wait_done([record], SETTLE)
        owner.rsp_block = False
        await bench.wait_done([release], SETTLE)
    owner.config.srsp_delay = (0, 0)

    found = answers(bench, 0, address, mark)
    bench.log.info("line %#x %s offset %d: answers %s, RelComp %d, %s done %d", address,
                   "WriteBack" if dirty else "Evict", offset, answered_names(found), release.done, record, record.done)
    expect([kind for _, kind in found] == [SRSP_RELEASE_PENDING],
           f"core 0 answered {answered_names(found)}, expected one ReleasePending")
    if relcomp_first:
        expect(release.done < found[0][0], f"answer at {found[0][0]} left before RelComp at {release.done}")
    else:
        expect(found[0][0] < release.done, f"answer at {found[0][0]} left after RelComp at {release.done}")
    sent = snoops(bench, address, mark)
    expect([(core, opcode) for _, core, opcode in sent] == [(0, SNP_INVALID)],
           f"expected one SnpInvalid to core 0, saw {describe(sent)}")
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataE")
    expect(requester.state(address) == "E", f"core 1 holds line {address:#x} in {requester.state(address)}")
    expect(len(reads(bench, address, mark)) == expected_reads,
           f"{len(reads(bench, address, mark))} memory reads of line {address:#x}, expected {expected_reads}")


async def sharer_crossing_bi(bench, set_index, answer_delay):
    """A sharer's Evict crosses the SnpInvalid of a BI, which completes before the Evict is looked up."""
    lines = [make_line(1, set_index, 0x70 + way) for way in range(NUM_WAYS)]
    for core in (2, 3):
        await bench.wait_done([bench.request(core, REQ_READ_SHARED, address) for address in lines], 4000)
    sharer = bench.l1[2]
    sharer.snp_block = True
    mark = bench.cycle
    newcomer = bench.request(4, REQ_READ_SHARED, make_line(1, set_index, 0x90))
    await bench.wait_until(lambda: offered_snoop(bench, 2) is not None, 300, "a BI snoop to core 2")
    victim = offered_snoop(bench, 2).line
    expect(victim in lines, f"core 2 was snooped for line {victim:#x}, which is not in the full set")

    # the Evict is offered in the cycle the snoop is taken, and its answer follows after answer_delay cycles
    sharer.config.srsp_delay = (answer_delay, answer_delay)
    release = bench.release(2, victim)
    sharer.snp_block = False
    await bench.wait_done([newcomer, release], SETTLE)
    sharer.config.srsp_delay = (0, 0)

    found = answers(bench, 2, victim, mark)
    expect([kind for _, kind in found] == [SRSP_RELEASE_PENDING],
           f"core 2 answered {answered_names(found)} for line {victim:#x}, expected one ReleasePending")
    expect(newcomer.rsp_opcode == RSP_DATA_E, f"{newcomer} got {RSP_NAMES.get(newcomer.rsp_opcode)}")
    expect(not bench.l1[3].holds(victim), f"core 3 still holds back-invalidated line {victim:#x}")


@cocotb.test()
@top_test
async def test_model_release_crossing_no_error(dut):
    bench, firmware = await start_with_firmware(dut)

    # Each crossing runs on a line that the owner's miss filled into the slice, where the requester's lookup
    # hits, and on one kept out of it with allocation disabled, whose read after the answer goes to memory.
    index = 0
    for held in (True, False):
        if held:
            expected_reads = await filled_line_reads(bench)
        else:
            await allocation_off(bench)
            expected_reads = 1
        for dirty in (False, True):
            for relcomp_first in (True, False):
                for offset in (0, 2, 6):
                    address = make_line(index & 1, 0x40 + index, 0x31)
                    index += 1
                    await owner_crossing(bench, address, relcomp_first, offset, dirty, expected_reads)
    await allocation_on(bench)
    for step, answer_delay in enumerate((0, 1, 2, 4, 8)):
        await sharer_crossing_bi(bench, 0x180 + step, answer_delay)

    # a release that crosses an invalidation is no protocol error
    counts = await firmware.counters()
    expect(counts[ERR_PROTOCOL] == 0, f"{counts[ERR_PROTOCOL]} protocol errors counted for release crossings")
    await bench.finish()


# RESERVED BI ENTRIES
async def own_sets(bench, bank, owners, tag):
    """Fills one set per (core, set) pair with lines that the core holds in E."""
    records = []
    for core, set_index in owners:
        records += [bench.request(core, REQ_READ_UNIQUE, make_line(bank, set_index, tag + way))
                    for way in range(NUM_WAYS)]
    await bench.wait_done(records, 6000)
    return {set_index: [make_line(bank, set_index, tag + way) for way in range(NUM_WAYS)]
            for _, set_index in owners}


class BusyEntries:
    """Every reserved BI entry of a bank held by a BI whose victim's holder does not take its snoop."""

    def __init__(self, bench, bank, first_set, tag):
        self.bench = bench
        self.bank = bank
        self.holders = list(range(2, 2 + BI_ENTRIES))
        self.newcomers = list(range(2 + BI_ENTRIES, 2 + 2 * BI_ENTRIES))
        self.sets = [first_set + index for index in range(BI_ENTRIES)]
        self.target_set = first_set + BI_ENTRIES
        self.target_owner = 2 + 2 * BI_ENTRIES
        self.tag = tag
        self.misses = []

    async def fill(self):
        owners = list(zip(self.holders, self.sets)) + [(self.target_owner, self.target_set)]
        sets = await own_sets(self.bench, self.bank, owners, self.tag)
        self.target_lines = sets[self.target_set]
        for core in self.holders:
            self.bench.l1[core].snp_block = True
        self.misses = [self.bench.request(core, REQ_READ_SHARED, make_line(self.bank, set_index, self.tag + 0x40))
                       for core, set_index in zip(self.newcomers, self.sets)]
        await self.bench.wait_until(lambda: all(offered_snoop(self.bench, core) for core in self.holders), 400,
                                    "a BI snoop waiting at every blocked holder")
        for core, set_index in zip(self.holders, self.sets):
            snp = offered_snoop(self.bench, core)
            expect(line_set(snp.line) == set_index and snp.opcode == SNP_INVALID,
                   f"core {core} is offered {snp}, expected a BI of set {set_index:#x}")

    def target(self, step):
        return make_line(self.bank, self.target_set, self.tag + 0x80 + step)

    def free(self, index):
        self.bench.l1[self.holders[index]].snp_block = False

    async def free_all(self):
        for index in range(BI_ENTRIES):
            self.free(index)
            await self.bench.cycles(5)
        await self.bench.wait_done(self.misses, SETTLE)


async def expect_parked(bench, records, cycles=300):
    mark = bench.cycle
    await bench.cycles(cycles)
    for record in records:
        expect(record.accepted >= 0, f"{record} was not accepted")
        expect(record.done < 0 and not reads(bench, record.line, mark),
               f"{record} was served while every BI entry was busy")


@cocotb.test()
@top_test
async def test_model_bi_waiter_wake(dut):
    bench = await start(dut)
    for round_index, bank in enumerate((0, 1)):
        busy = BusyEntries(bench, bank, 0x100 + 8 * round_index, 0x200)
        await busy.fill()
        mark = bench.cycle
        record = bench.request(0, REQ_READ_SHARED, busy.target(0))
        await expect_parked(bench, [record])

        # one freed BI entry must reach the waiter on its own, with the other three still held
        busy.free(0)
        await bench.wait_done([record], SETTLE)
        expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}")
        evicted = victims(bench, bank, busy.target_set, mark)
        expect(len(evicted) == 1 and evicted <= set(busy.target_lines),
               f"target set back-invalidated {sorted(evicted)}, expected one of core {busy.target_owner}'s lines")
        await busy.free_all()
    await bench.finish()


@cocotb.test()
@top_test
async def test_model_bi_age_order(dut):
    bench = await start(dut)
    stream = 12
    for round_index, free_after in enumerate(range(10)):
        busy = BusyEntries(bench, round_index & 1, 0x140 + 8 * round_index, 0x300)
        await busy.fill()
        waiter = bench.request(0, REQ_READ_SHARED, busy.target(0))
        await expect_parked(bench, [waiter])

        # core 1 keeps missing in the same set, and a BI entry frees while it streams
        later = []
        for step in range(stream):
            if step == free_after:
                busy.free(0)
            later.append(bench.request(1, REQ_READ_SHARED, busy.target(1 + step)))
            await bench.cycles(1)
        await bench.wait_done([waiter] + later, 4000)

        first_reads = sorted((min(reads(bench, record.line, record.queued), default=bench.cycle), record.core,
                              record.line) for record in [waiter] + later)
        bench.log.info("free after %d misses: first reads %s", free_after,
                       ", ".join(f"core {core}@{cycle}" for cycle, core, _ in first_reads[:4]))
        expect(first_reads[0][1] == 0,
               f"core {first_reads[0][1]} line {first_reads[0][2]:#x} read memory first, ahead of {waiter}")
        overtaken = [record for record in later if record.done <= waiter.done]
        expect(not overtaken, f"{waiter} done at {waiter.done} after later misses "
                              f"{', '.join(f'{r} at {r.done}' for r in overtaken)}")
        await busy.free_all()
    await bench.finish()


@cocotb.test()
@top_test
async def test_model_bi_claim_passes(dut):
    bench = await start(dut)
    for round_index, bank in enumerate((0, 1)):
        busy = BusyEntries(bench, bank, 0x1C0 + 8 * round_index, 0x400)
        await busy.fill()
        owner = bench.l1[busy.target_owner]
        dirty_line = busy.target_lines[5]
        owner.write(dirty_line)
        older = bench.request(0, REQ_READ_SHARED, busy.target(0))
        await bench.cycles(4)
        younger = bench.request(1, REQ_READ_UNIQUE, busy.target(1))
        await expect_parked(bench, [older, younger])

        # the WriteBack empties a way while both requests are parked for a BI entry
        release = bench.release(busy.target_owner, dirty_line)
        await bench.wait_done([release], SETTLE)
        mark = bench.cycle

        # one BI entry frees, the older request takes the empty way, and the younger must still be woken
        busy.free(0)
        await bench.wait_done([older, younger], SETTLE)
        evicted = victims(bench, bank, busy.target_set, mark)
        expect(len(evicted) == 1, f"target set back-invalidated {sorted(evicted)} after the WriteBack, expected "
                                  "one line, since one of the two misses had the emptied way")
        await busy.free_all()
    await bench.finish()
