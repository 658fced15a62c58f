import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from common import allocation_off, expect, holders, open_firmware, seed, start, start_bench, top_test
from env.bench import Bench
from env.bypass import counter_offset
from env.channels import (
    CORE_MAX_RELS, CORE_REQ, CORE_SNP, REL_EVICT, REL_WRITE_BACK, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E,
    RSP_DATA_S, RSP_NAMES, RSP_REL_COMP, SNP_INVALID, Snp, make_line, split_line,
)
from env.firmware import ERR_MEM_READ, ERR_PROTOCOL, ID_VALUE, RWZ_ID
from env.l1_model import MODIFIED, L1Config, L1Model, RelBeat, Release
from test_crossing import crossing

# whole-test watchdogs in simulated time, 10 ns a cycle
WATCHDOG_US = 3000


async def offered_snoop(bench, core, timeout, what):
    """Waits until the node offers core a snoop, whether or not the core takes it, and returns it."""
    dut = bench.dut
    for _ in range(timeout):
        await FallingEdge(dut.clk)
        await ReadOnly()
        if int(dut.node_core_snp_valid.value) >> core & 1:
            # only this core's lane is converted, since a four-state simulator shows X in idle lanes
            text = str(dut.node_core_snp.value)
            low = core * CORE_SNP.width
            return Snp.from_word(int(text[len(text) - low - CORE_SNP.width:len(text) - low], 2))
    bench.checker.error(f"no snoop offered to core {core} within {timeout} cycles while waiting for {what}")
    bench.checker.raise_if_failed()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_dr12_bi_dirty_beats_meet_read(dut):
    """The reader of a back-invalidated dirty line must get the dirty data whatever the timing of its lookup."""
    bench = await start(dut, srsp_delay=(0, 0))
    owner, newcomer, reader = 1, 2, 3
    timings = []
    for index, offset in enumerate(range(-6, 14)):
        bank = index & 1
        set_index = 0x100 + index
        lines = [make_line(bank, set_index, 0x400 + way) for way in range(16)]
        await bench.wait_done([bench.request(owner, REQ_READ_UNIQUE, address) for address in lines], 6000)
        for address in lines:
            bench.l1[owner].write(address)
        bench.l1[owner].snp_block = True
        miss = bench.request(newcomer, REQ_READ_SHARED, make_line(bank, set_index, 0x500))
        snoop = await offered_snoop(bench, owner, 2000, f"the back-invalidation of {miss}")
        victim = snoop.line
        expect(snoop.opcode == SNP_INVALID and victim in lines, f"{miss} led to {snoop}, expected a SnpInvalid of a "
                                                                "line of its set")
        await FallingEdge(dut.clk)
        golden = bench.model.golden(victim)
        # the owner takes the snoop in the next cycle and its two dirty beats follow back to back
        if offset < 0:
            record = bench.request(reader, REQ_READ_SHARED, victim)
            await bench.cycles(-offset)
            released = bench.cycle
            bench.l1[owner].snp_block = False
        else:
            released = bench.cycle
            bench.l1[owner].snp_block = False
            await bench.cycles(offset)
            record = bench.request(reader, REQ_READ_SHARED, victim)
        await bench.wait_done([miss, record], 3000)
        answers = [cycle for cycle, kind, core, answer in bench.events
                   if kind == "srsp" and core == owner and answer["line"] == victim and cycle >= released]
        timings.append((offset, record.accepted - (answers[0] if answers else released)))
        expect(record.data == golden, f"offset {offset}: {record} got stale data, not the dirty line that the "
                                      "back-invalidation wrote")
        expect(record.rsp_opcode == RSP_DATA_E, f"offset {offset}: {record} got "
                                                f"{RSP_NAMES.get(record.rsp_opcode)}, expected DataE after the BI")
    bench.log.info("reader REQ accepted relative to the owner's last dirty beat: %s", timings)
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_dr13_bi_waiter_passes_wakeup(dut):
    """P parks for a BI entry, Q parks behind it, an Evict lets P through without a victim, and Q must finish."""
    bench = await start(dut, srsp_delay=(0, 0))
    busy_sets = [0x180 + index for index in range(4)]
    p_set, q_set = 0x190, 0x191
    blocked = (3, 5)
    for set_index in busy_sets:
        await bench.wait_done([bench.request(3, REQ_READ_SHARED, make_line(0, set_index, 0x100 + way))
                               for way in range(16)], 6000)
    await bench.wait_done([bench.request(1, REQ_READ_SHARED, make_line(0, p_set, 0x100 + way)) for way in range(16)],
                          6000)
    await bench.wait_done([bench.request(4, REQ_READ_SHARED, make_line(0, q_set, 0x100 + way)) for way in range(16)],
                          6000)
    p_lines = [make_line(0, p_set, 0x100 + way) for way in range(16)]
    tag = 0x200
    refill = 0x800
    unvictimized = 0
    victimized = 0
    for q_offset in range(0, 24, 2):
        for evict_offset in (0, 4, 8, 12, 16, 24, 40):
            tag += 1
            # P's set must be full again, since an earlier round may have left a way free
            p_lines = [address for address in p_lines if holders(bench, address)]
            while len(p_lines) < 16:
                refill += 1
                p_lines.append(make_line(0, p_set, refill))
                await bench.acquire(1, REQ_READ_SHARED, p_lines[-1])
            for core in blocked:
                bench.l1[core].snp_block = True
            fillers = [bench.request(5, REQ_READ_SHARED, make_line(0, set_index, tag)) for set_index in busy_sets]
            await bench.cycles(30)
            p_record = bench.request(6, REQ_READ_SHARED, make_line(0, p_set, tag))
            await bench.cycles(30)
            expect(p_record.done < 0, f"{p_record} finished while every BI entry was busy")
            candidates = [address for address in p_lines if len(holders(bench, address)) == 1
                          and bench.l1[holders(bench, address)[0]].can_release(address)]
            expect(candidates, "no line of P's set can be evicted")
            mark = bench.cycle
            for core in blocked:
                bench.l1[core].snp_block = False
            steps = sorted([(q_offset, "q"), (evict_offset, "evict")])
            elapsed = 0
            q_record = release = None
            for offset, action in steps:
                await bench.cycles(offset - elapsed)
                elapsed = offset
                if action == "q":
                    q_record = bench.request(7, REQ_READ_SHARED, make_line(0, q_set, tag))
                else:
                    # P may have taken the line as its victim meanwhile
                    left = [address for address in candidates if len(holders(bench, address)) == 1
                            and bench.l1[holders(bench, address)[0]].can_release(address)]
                    if left:
                        release = bench.release(holders(bench, left[0])[0], left[0])
            await bench.wait_done(fillers + [p_record, q_record] + ([release] if release else []), 3000)
            p_lines.append(p_record.line)
            p_bi = [snp for cycle, kind, core, snp in bench.events
                    if kind == "snp" and cycle >= mark and (snp.line >> 1) & 0x3FF == p_set and snp.line != p_record.line]
            answers = [cycle for cycle, kind, core, answer in bench.events
                       if kind == "srsp" and core in blocked and cycle >= mark]
            bench.log.info("Q at +%d, Evict at +%d: BI answers from +%s to +%s, Evict RelComp +%s, P done +%d, Q "
                           "done +%d, P victim %s", q_offset, evict_offset, answers[0] - mark if answers else None,
                           answers[-1] - mark if answers else None, release.done - mark if release else None,
                           p_record.done - mark,
                           q_record.done - mark, bool(p_bi))
            if p_bi:
                victimized += 1
            else:
                unvictimized += 1
    bench.log.info("P found a free way without a back-invalidation in %d rounds and took a victim in %d",
                   unvictimized, victimized)
    expect(unvictimized > 0, "P never went through without a victim, the case was not reached")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_dr15_retry_after_read_error(dut):
    lines = [make_line(0, 0x50, 0x710), make_line(1, 0x51, 0x710), make_line(0, 0x52, 0x710)]
    bench = await start(dut, lines=lines)
    driver = open_firmware()
    # a fill from the errored R would stay poisoned in the slice and serve the retry, so allocation is
    # disabled to serve it from the recovered memory
    await allocation_off(bench)
    retries = []
    for index, (address, first, again) in enumerate(zip(lines, (REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_SHARED),
                                                        (REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_READ_UNIQUE))):
        core = 4 + index
        bench.mems[address & 1].read_if.error_lines.add(address)
        bench.error_lines.add(address)
        record = await bench.acquire(core, first, address)
        expect(record.err_beats == [1, 1], f"{record} err flags {record.err_beats}, expected both set")
        bench.mems[address & 1].read_if.error_lines.discard(address)
        bench.error_lines.discard(address)
        if index == 2:
            # a second core shares the line first, so the retry meets a shared entry
            await bench.acquire(9, REQ_READ_SHARED, address)
        mark = bench.cycle
        if index == 0:
            # The specification serves the retry "as if the bit were clear" but does not say whether an owned
            # entry left with no holder answers DataE (a miss) or DataS (owner skipped), so both are taken here.
            bench.model.incoherent.add(address)
        retry = await bench.acquire(core, again, address, timeout=2000)
        if index == 0:
            expect(retry.rsp_opcode in (RSP_DATA_E, RSP_DATA_S) and retry.data == bench.model.golden(address),
                   f"{retry} got {RSP_NAMES.get(retry.rsp_opcode)} with data other than memory's")
            bench.model.incoherent.discard(address)
        retries.append(retry)
        expect(retry.err == 0, f"{retry} after the memory recovered has its error flag set")
        own = [c for c, kind, target, snp in bench.events if kind == "snp" and target == core and c >= mark]
        expect(not own, f"{retry} snooped its own requester")
        reads = [c for c, bank, line in bench.ar_starts if line == address and c >= mark]
        expect(reads, f"{retry} was not served from memory")
    await bench.wait_done([bench.release(4 + index, address) for index, address in enumerate(lines)])
    ident = await driver.read(RWZ_ID)
    expect(ident == ID_VALUE, f"RWZ_ID reads {ident:#x}, the error counters cannot be read")
    protocol = await driver.read(counter_offset(ERR_PROTOCOL))
    memory = await driver.read(counter_offset(ERR_MEM_READ))
    expect(protocol == len(retries), f"protocol error counter {protocol}, expected {len(retries)}")
    expect(memory == len(lines), f"memory read error counter {memory}, expected {len(lines)}")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_dr18_release_on_held_subarray(dut):
    """Snoop-served requests keep the traffic lane on even sets while WriteBacks there cross snoops."""
    rng = random.Random(seed() * 17 + 18)
    pool = list(dict.fromkeys(make_line(0, 2 * rng.randrange(512), rng.randrange(1, 1 << 10)) for _ in range(160)))
    config = L1Config(p_request=1.0, p_unique=0.5, p_clean_unique=0.3, p_release=0.02, p_access=0.3, lines=pool,
                      capacity=24)
    bench = await start(dut, lines=pool, config=config)
    for core in (1, 2):
        bench.l1[core].config.p_request = 0.0
        bench.l1[core].config.p_release = 0.0
        bench.l1[core].config.p_access = 0.0
    await bench.cycles(800)
    before = sum(1 for event in bench.events if event[1] == "req")
    begin = bench.cycle
    index = 0
    crossings = 0

    # Under this load the request can be looked up after the WriteBack, which is then not a crossing. The
    # releases still have to be looked up in bounded time, so both orders are checked and counted.
    for opcode in (REQ_READ_SHARED, REQ_READ_UNIQUE):
        for snoop_offset in (0, 1, 2, 4):
            address = make_line(0, 2 * (0x40 + index), 0x3000 + index)
            index += 1
            record, release, crossed = await crossing(bench, address, opcode, snoop_offset, relcomp_hold=40,
                                                      release_first=True)
            crossings += crossed
            bench.log.info("%s %s: request done %d cycles after acceptance, WriteBack REL %d RelComp %d",
                           "crossing" if crossed else "release first", record, record.done - record.accepted,
                           release.accepted, release.done)
    accepted = sum(1 for event in bench.events if event[1] == "req") - before
    rate = accepted / max(1, bench.cycle - begin)
    bench.log.info("even-set requests accepted per cycle during the crossings: %.3f", rate)
    bench.log.info("%d of %d WriteBacks crossed the request's snoop", crossings, index)
    expect(crossings > 0, f"none of the {index} WriteBacks crossed a snoop, every request was looked up after them")
    expect(rate > 0.25, f"only {rate:.3f} requests per cycle, the traffic lane was not held on one sub-array")
    await bench.finish(60000)


class GreedyReleaser(L1Model):
    """An L1 that sends releases past the four-release limit, reusing the two-bit release ids in turn."""

    def reset(self):
        super().reset()
        self.sent = 0

    def can_release(self, line):
        return line in self.lines and line not in self.request_by_line and line not in self.release_by_line

    def release(self, line, cycle=0):
        entry = self.lines.pop(line)
        opcode = REL_WRITE_BACK if entry.state == MODIFIED else REL_EVICT
        rid = self.sent % CORE_MAX_RELS
        record = Release(self.core, opcode, rid, line, entry.data, cycle)
        self.releases[self.sent] = record
        self.release_by_line[line] = record
        self.sent += 1
        if opcode == REL_WRITE_BACK:
            low, high = split_line(entry.data)
            self.rel_queue.append((record, RelBeat(opcode, rid, line, 0, low)))
            self.rel_queue.append((record, RelBeat(opcode, rid, line, 1, high)))
        else:
            self.rel_queue.append((record, RelBeat(opcode, rid, line, 1, 0)))
        return record

    def on_rsp(self, beat, cycle):
        if beat.opcode != RSP_REL_COMP:
            return super().on_rsp(beat, cycle)
        waiting = sorted(key for key, record in self.releases.items() if record.id == beat.id and record.accepted >= 0)
        if not waiting:
            self.error(f"RelComp id {beat.id} matches no accepted release")
            return None
        record = self.releases.pop(waiting[0])
        del self.release_by_line[record.line]
        record.done = cycle
        return record


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_c3_fifth_release_held_off(dut):
    greedy = 1
    bench = Bench(dut, seed=seed(), l1_config=L1Config())
    model = GreedyReleaser(greedy, bench.model, bench.checker, L1Config(), seed())
    model.error_lines = bench.error_lines
    bench.l1[greedy] = model
    await start_bench(bench)
    lines = [make_line(index & 1, 0x240 + index, 0x77) for index in range(24)]
    await bench.wait_done([bench.request(greedy, REQ_READ_SHARED, address) for address in lines[:16]])
    await bench.wait_done([bench.request(greedy, REQ_READ_SHARED, address) for address in lines[16:]])
    for address in lines[::2]:
        model.write(address)

    held = []

    async def watch():
        while True:
            await FallingEdge(dut.clk)
            await ReadOnly()
            if int(dut.core_node_rel_valid.value) >> greedy & 1 and not int(dut.node_core_rel_ready.value) >> greedy & 1:
                held.append(bench.cycle)

    watcher = cocotb.start_soon(watch())
    model.rsp_block = True
    releases = [model.release(address, bench.cycle) for address in lines]
    others = [bench.request(2, REQ_READ_SHARED, make_line(index & 1, 0x260 + index, 0x77)) for index in range(8)]
    await bench.cycles(400)
    taken = [record for record in releases if record.accepted >= 0]
    bench.log.info("%d of %d releases taken while RSP was held low, REL ready low in %d cycles", len(taken),
                   len(releases), len(held))
    expect(not any(record.done >= 0 for record in releases), "a RelComp arrived while RSP ready was low")
    expect(len(taken) < len(releases) and held, f"all {len(releases)} releases were taken with no RelComp "
                                                "delivered, so REL ready never held the core off")
    per_bank = [sum(1 for record in taken if record.line & 1 == bank) for bank in (0, 1)]
    expect(max(per_bank) <= 4, f"{per_bank} releases per bank taken while no RelComp could drain, more than the four "
                               "RelComp queue places of a bank")
    await bench.wait_done(others, 3000)
    model.rsp_block = False
    await bench.wait_done(releases, 3000)
    watcher.cancel()
    driver = open_firmware()
    ident = await driver.read(RWZ_ID)
    expect(ident == ID_VALUE, f"RWZ_ID reads {ident:#x}, the error counters cannot be read")
    protocol = await driver.read(counter_offset(ERR_PROTOCOL))
    # every release taken while four were outstanding is logged, and the first four never are
    expect(len(taken) - 4 <= protocol <= len(releases) - 4,
           f"protocol error counter {protocol} after {len(releases)} releases, {len(taken)} of them taken while "
           "RSP was held low")
    await bench.finish()


@cocotb.test(timeout_time=WATCHDOG_US, timeout_unit="us")
@top_test
async def test_c2_req_ready_ignores_payload(dut):
    """REQ ready must be the same for an offer to either bank, checked by flipping PA[6] within the cycle."""
    rng = random.Random(seed() * 17 + 2)
    pool = list(dict.fromkeys(make_line(0, rng.randrange(1024), rng.randrange(1, 1 << 10)) for _ in range(2048)))
    config = L1Config(p_request=1.0, p_unique=0.5, p_clean_unique=0.0, p_release=0.0, p_access=0.05, lines=pool,
                      capacity=256, snp_ready=0.5)
    bench = await start(dut, lines=pool, config=config)
    width = CORE_REQ.width
    probed = {"offers": 0, "low": 0, "changed": 0}
    samples = []

    async def probe(cycles):
        for _ in range(cycles):
            await FallingEdge(dut.clk)
            await Timer(2, "ns")
            valid = int(dut.core_node_req_valid.value)
            original = int(dut.core_node_req.value)
            for step in range(16):
                core = (bench.cycle + step) % 16
                if not valid >> core & 1:
                    continue
                before = int(dut.node_core_req_ready.value) >> core & 1
                dut.core_node_req.value = original ^ (1 << (core * width))
                await Timer(1, "ns")
                flipped = int(dut.node_core_req_ready.value) >> core & 1
                dut.core_node_req.value = original
                await Timer(100, "ps")
                probed["offers"] += 1
                probed["low"] += int(not before)
                if before != flipped:
                    probed["changed"] += 1
                    if len(samples) < 4:
                        samples.append((bench.cycle, core, before, flipped))
                break

    await bench.cycles(1500)
    await probe(3000)
    bench.log.info("REQ ready probes: %s, first changes (cycle, core, ready, ready with PA[6] flipped) %s", probed,
                   samples)
    expect(probed["low"] > 100, f"REQ ready was low in only {probed['low']} probed offers, the queues never filled")
    expect(probed["changed"] == 0, f"REQ ready followed the offered PA[6] in {probed['changed']} of "
                                   f"{probed['offers']} probed cycles, e.g. {samples}")
    await bench.finish(60000)
