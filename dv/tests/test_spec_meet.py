import cocotb
from cocotb.triggers import FallingEdge, ReadOnly

from common import (
    answered, answers_of, describe, expect, filled_line_reads, open_firmware, reads, seed, snoops, start,
    start_bench, start_with_firmware, top_test, watchdog,
)
from env.bench import INIT_WALK_CYCLES, Bench
from env.channels import (
    REQ_CLEAN_UNIQUE, REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_RESERVED, RSP_COMP_E, RSP_DATA_E, RSP_DATA_S,
    REL_WRITE_BACK, REQ_NAMES, RSP_NAMES, SNP_INVALID, SNP_NAMES, SNP_SHARED, SRSP_NO_COPY, SRSP_RELEASE_PENDING, line_set,
    make_line,
)
from env.firmware import (
    ERR_DOMAIN, ERR_NAMES, ERR_PROTOCOL, RWZ_CNT, RWZ_ERR_INFO, RWZ_MODE, RWZ_STATUS, decode_status,
)
from env.l1_model import L1Config
from rcfg_checks import move_word
from test_crossing import crossing
from test_review import GreedyReleaser

# cycles that a core keeps a sweep snoop before answering it
ANSWER_HOLD = 300


async def protocol_count(firmware):
    return await firmware.read(RWZ_CNT + 4 * ERR_PROTOCOL)


async def expect_counters(firmware, expected, what):
    counts = await firmware.counters()
    want = [expected.get(cls, 0) for cls in range(8)]
    expect(counts == want, f"error counters {dict(zip(ERR_NAMES, counts))} {what}, expected "
                           f"{dict(zip(ERR_NAMES, want))}")


# SWEEP BI AND VICTIM BI OF ONE LINE
async def oldest_single_holder(bench, bank, set_index, owner, pair, tag):
    """The owner takes the first line of a set and dirties it, then two other cores share the other 15 lines.
    The owner's line is then the oldest way and the only one with a single holder, which a pseudo-LRU choice biased
    toward few sharers takes as the next victim."""
    target = make_line(bank, set_index, tag)
    await bench.acquire(owner, REQ_READ_UNIQUE, target)
    bench.l1[owner].write(target)
    others = [make_line(bank, set_index, tag + 1 + way) for way in range(15)]
    for core in pair:
        await bench.wait_done([bench.request(core, REQ_READ_SHARED, address) for address in others], 6000)
    return target


async def clean_meets_victim(bench, firmware, scope, bank, set_index, owner, requester):
    target = await oldest_single_holder(bench, bank, set_index, owner, (owner + 1, owner + 2), 0x300)
    owner_l1 = bench.l1[owner]
    owner_l1.config.srsp_delay = (ANSWER_HOLD, ANSWER_HOLD)
    if scope == "core":
        value = await firmware.stage_maint("clean", "core", owner)
    else:
        value = await firmware.stage_maint("clean", "range", base=target << 6, limit=target << 6)
    written = await firmware.issue(value)

    # a miss in the set while the clean's SnpShared waits for its answer
    await bench.wait_until(lambda: bench.snoops_to(owner, written, target), 6000,
                           f"the clean's snoop of line {target:#x} at core {owner}")
    first = bench.snoops_to(owner, written, target)[0]
    newcomer = bench.request(requester, REQ_READ_SHARED, make_line(bank, set_index, 0x3F0))
    await bench.wait_done([newcomer], 4000)
    await firmware.wait_command(value, 10000)
    owner_l1.config.srsp_delay = (0, 0)
    await bench.cycles(ANSWER_HOLD + 100)

    answered(newcomer, RSP_DATA_E)
    found = [(cycle, snp.opcode) for cycle, snp in bench.snoops_to(owner, written, target)]
    expect(first[1].opcode == SNP_SHARED, f"clean by {scope} sent {SNP_NAMES[first[1].opcode]} to the owner")
    victims = sorted({snp.line for cycle, kind, _, snp in bench.events
                      if kind == "snp" and cycle >= newcomer.accepted and snp.opcode == SNP_INVALID
                      and line_set(snp.line) == set_index and snp.line & 1 == bank})
    expect(len(victims) == 1, f"clean by {scope}: the miss in set {set_index:#x} back-invalidated "
                              f"{[hex(v) for v in victims]}, expected one line")
    if victims != [target]:
        # the victim choice is free, so the two BIs need not meet
        bench.log.info("clean by %s: the victim was line %#x, not the cleaned line", scope, victims[0])
        expect([opcode for _, opcode in found] == [SNP_SHARED] and owner_l1.state(target) == "S",
               f"clean by {scope}: owner core {owner} got {[(c, SNP_NAMES[o]) for c, o in found]} and holds line "
               f"{target:#x} in {owner_l1.state(target)}, expected the clean's SnpShared alone and S")
        return False
    done = answers_of(bench, owner, target, written)
    expect([opcode for _, opcode in found] == [SNP_SHARED, SNP_INVALID],
           f"clean by {scope}: owner core {owner} got {[(c, SNP_NAMES[o]) for c, o in found]} for line "
           f"{target:#x}, expected the clean's SnpShared and then the victim's SnpInvalid")
    if len(found) == 2 and done:
        expect(found[1][0] > done[0], f"clean by {scope}: victim SnpInvalid at cycle {found[1][0]} before the "
                                      f"owner answered the clean's SnpShared at cycle {done[0]}")
    expect(not owner_l1.holds(target), f"owner core {owner} still holds line {target:#x}")
    return True


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_clean_sweep_meets_victim_bi(dut):
    """A miss picks as victim a line whose clean is waiting for the owner's answer. The victim's SnpInvalid may
    reach the owner only after it has answered the clean's SnpShared, because one entry of a line is active at a
    time."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    met = [await clean_meets_victim(bench, firmware, "core", 0, 0x0C4, owner=4, requester=9),
           await clean_meets_victim(bench, firmware, "range", 1, 0x1D3, owner=10, requester=3)]
    bench.log.info("the victim BI met the clean's BI in %d of 2 cases", sum(met))
    await bench.finish()


async def clean_meets_request(bench, firmware, opcode, bank, set_index, owner, requester):
    """The owner dirties a line, a clean by core snoops it with the answer held, and another core asks for the
    line meanwhile. The request waits for the clean and then finds the owner in S with the line not owned."""
    target = make_line(bank, set_index, 0x320)
    await bench.acquire(owner, REQ_READ_UNIQUE, target)
    value = bench.random.getrandbits(512)
    bench.l1[owner].write(target, value)
    owner_l1 = bench.l1[owner]
    owner_l1.config.srsp_delay = (ANSWER_HOLD, ANSWER_HOLD)
    command = await firmware.stage_maint("clean", "core", owner)
    written = await firmware.issue(command)
    await bench.wait_until(lambda: bench.snoops_to(owner, written, target), 6000,
                           f"the clean's snoop of line {target:#x} at core {owner}")
    record = bench.request(requester, opcode, target)
    await bench.wait_done([record], 4000)
    await firmware.wait_command(command, 10000)
    owner_l1.config.srsp_delay = (0, 0)

    found = [(cycle, snp.opcode) for cycle, snp in bench.snoops_to(owner, written, target)]
    done = answers_of(bench, owner, target, written)
    name = REQ_NAMES[opcode]
    expect(done and record.first_beat > done[0], f"{name} answered at {record.first_beat}, before the owner's "
                                                 f"answer to the clean at {done}")
    expect(record.data == value, f"{record} did not get the owner's dirty data")
    if opcode == REQ_READ_UNIQUE:
        answered(record, RSP_DATA_E)
        expect([opcode_ for _, opcode_ in found] == [SNP_SHARED, SNP_INVALID] and found[1][0] > done[0],
               f"owner core {owner} got {[(c, SNP_NAMES[o]) for c, o in found]}, expected the clean's SnpShared "
               f"and, after its answer at {done[0]}, the ReadUnique's SnpInvalid")
    else:
        answered(record, RSP_DATA_S)
        expect([opcode_ for _, opcode_ in found] == [SNP_SHARED],
               f"owner core {owner} got {[(c, SNP_NAMES[o]) for c, o in found]}, expected only the clean's "
               "SnpShared, since the line is no longer owned")
        expect(bench.l1[owner].state(target) == "S", f"owner holds line {target:#x} in "
                                                     f"{bench.l1[owner].state(target)}, expected S")


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_clean_sweep_meets_request(dut):
    """A ReadUnique and a ReadShared of a line whose clean waits for the owner's answer. Each waits for the clean
    and then follows the not-owned rows of the outcome table with the owner's dirty data in memory."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await clean_meets_request(bench, firmware, REQ_READ_UNIQUE, 0, 0x0D2, owner=4, requester=9)
    await clean_meets_request(bench, firmware, REQ_READ_SHARED, 1, 0x1D7, owner=11, requester=2)
    await bench.finish()


async def invalidating_sweep_meets_request(bench, firmware, kind, bank, set_index, swept, requester):
    """The swept core dirties a line that it alone holds, and the sweep's SnpInvalid of it is answered late.
    A ReadShared of the line meanwhile waits for the sweep's BI, misses, and reads the written-back data."""
    target = make_line(bank, set_index, 0x330)
    await bench.acquire(swept, REQ_READ_UNIQUE, target)
    value = bench.random.getrandbits(512)
    bench.l1[swept].write(target, value)
    swept_l1 = bench.l1[swept]
    swept_l1.config.srsp_delay = (ANSWER_HOLD, ANSWER_HOLD)
    if kind == "move":
        await firmware.stage_move(swept, 3)
        command = move_word()
    else:
        command = await firmware.stage_maint("clean_inv", "core", swept)
    written = await firmware.issue(command)
    await bench.wait_until(lambda: bench.snoops_to(swept, written, target), 6000,
                           f"the {kind} sweep's snoop of line {target:#x} at core {swept}")
    record = bench.request(requester, REQ_READ_SHARED, target)
    await bench.wait_done([record], 4000)
    await firmware.wait_command(command, 10000)
    swept_l1.config.srsp_delay = (0, 0)

    done = answers_of(bench, swept, target, written)
    found = [(cycle, SNP_NAMES[snp.opcode]) for cycle, snp in bench.snoops_to(swept, written, target)]
    expect(found and found[0][1] == "SnpInvalid" and len(found) == 1,
           f"{kind}: core {swept} got {found} for line {target:#x}, expected the sweep's SnpInvalid alone")
    expect(done and record.first_beat > done[0], f"{kind}: {record} answered at {record.first_beat}, before the "
                                                 f"swept core's answer at {done}")
    answered(record, RSP_DATA_E)
    expect(record.data == value, f"{kind}: {record} did not get the swept core's dirty data")
    # the BI keeps the dirty data in the slice, which the swept core's miss filled, so the ReadShared hits there
    expected = await filled_line_reads(bench)
    expect(len(reads(bench, target, written)) == expected,
           f"{kind}: {len(reads(bench, target, written))} reads of line {target:#x}, expected {expected}")


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_invalidating_sweep_meets_request(dut):
    """A ReadShared of a line whose only holder is being swept by a clean-invalidate or a MOVE, with the holder's
    answer held. The request waits for the sweep's BI, misses, and gets DataE with the holder's dirty data."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await invalidating_sweep_meets_request(bench, firmware, "clean_inv", 1, 0x0F4, swept=7, requester=8)
    await invalidating_sweep_meets_request(bench, firmware, "move", 0, 0x1F2, swept=5, requester=6)
    await bench.finish()


async def invalidating_sweep_meets_victim(bench, firmware, kind, bank, set_index, swept, kept, requester):
    """The swept core and the kept core share the oldest line of a full set, and 15 younger lines have three
    sharers each. Once the sweep's SnpInvalid has reached the swept core, whose answer is held, a miss in the
    set is expected to pick that line as the victim, because the pass left it with the one kept holder."""
    target = make_line(bank, set_index, 0x310)
    for core in (swept, kept):
        await bench.acquire(core, REQ_READ_SHARED, target)
    others = [make_line(bank, set_index, 0x311 + way) for way in range(15)]
    for core in (12, 13, 14):
        await bench.wait_done([bench.request(core, REQ_READ_SHARED, address) for address in others], 6000)
    swept_l1 = bench.l1[swept]
    swept_l1.config.srsp_delay = (ANSWER_HOLD, ANSWER_HOLD)
    if kind == "move":
        await firmware.stage_move(swept, 2)
        value = move_word()
    else:
        value = await firmware.stage_maint("clean_inv", "core", swept)
    written = await firmware.issue(value)

    await bench.wait_until(lambda: bench.snoops_to(swept, written, target), 6000,
                           f"the {kind} sweep's snoop of line {target:#x} at core {swept}")
    newcomer = bench.request(requester, REQ_READ_SHARED, make_line(bank, set_index, 0x3F1))
    await bench.wait_done([newcomer], 4000)
    await firmware.wait_command(value, 10000)
    swept_l1.config.srsp_delay = (0, 0)
    await bench.cycles(ANSWER_HOLD + 100)

    answered(newcomer, RSP_DATA_E)
    victims = sorted({snp.line for cycle, kind_, core, snp in bench.events
                      if kind_ == "snp" and cycle >= newcomer.accepted and core != swept
                      and snp.opcode == SNP_INVALID and line_set(snp.line) == set_index and snp.line & 1 == bank})
    expect(len(victims) == 1, f"{kind}: the miss in set {set_index:#x} back-invalidated "
                              f"{[hex(v) for v in victims]}, expected one line")
    if victims != [target]:
        # the victim choice is free, so the two BIs need not meet
        bench.log.info("%s: the victim was line %#x, not the swept line", kind, victims[0])
        expect(not bench.l1[swept].holds(target) and bench.l1[kept].state(target) == "S",
               f"{kind}: line {target:#x} held in {bench.l1[swept].state(target)} by the swept core and in "
               f"{bench.l1[kept].state(target)} by the kept core, expected I and S")
        return False
    done = answers_of(bench, swept, target, written)
    found = bench.snoops_to(kept, newcomer.accepted, target)
    expect(len(found) == 1 and done and found[0][0] > done[0],
           f"{kind}: victim snoops of line {target:#x} to core {kept} at {[cycle for cycle, _ in found]}, the sweep's "
           f"SnpInvalid to core {swept} answered at {done}, expected one snoop after that answer")
    expect(not bench.l1[swept].holds(target) and not bench.l1[kept].holds(target),
           f"{kind}: line {target:#x} still held after the sweep and the victim's BI")
    return True


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_invalidating_sweep_meets_victim_bi(dut):
    """A MOVE and a clean-invalidate by core leave a swept line in the filter with another holder. A miss then
    picks it as the victim while the sweep's SnpInvalid waits for its answer. The victim's SnpInvalid to the
    other holder may only follow that answer, because one entry of a line is active at a time."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    met = [await invalidating_sweep_meets_victim(bench, firmware, "clean_inv", 0, 0x0E6, swept=7, kept=8,
                                                 requester=9),
           await invalidating_sweep_meets_victim(bench, firmware, "move", 1, 0x1E5, swept=5, kept=6, requester=3)]
    bench.log.info("the victim BI met the sweep's BI in %d of 2 cases", sum(met))
    await bench.finish()

# CLEANUNIQUE AND A BACK-INVALIDATION OF ITS LINE
async def clean_unique_meets_victim(bench, set_index, delay):
    """Cores 1 and 2 share the oldest line of a full set, and 15 younger lines have three sharers each. Core 3
    misses in the set, which back-invalidates the shared line, and core 1 sends CleanUnique for it delay cycles
    later. Returns the CleanUnique's record and the line."""
    bank = set_index & 1
    target = make_line(bank, set_index, 0x700)
    for core in (1, 2):
        await bench.acquire(core, REQ_READ_SHARED, target)
    others = [make_line(bank, set_index, 0x701 + way) for way in range(15)]
    for core in (4, 5, 6):
        await bench.wait_done([bench.request(core, REQ_READ_SHARED, address) for address in others], 6000)
    newcomer = bench.request(3, REQ_READ_SHARED, make_line(bank, set_index, 0x7F0))
    await bench.cycles(delay)
    record = bench.request(1, REQ_CLEAN_UNIQUE, target)
    await bench.wait_done([newcomer, record], 6000)
    await bench.cycles(60)
    answered(newcomer, RSP_DATA_E)
    return record, target


@cocotb.test()
@top_test
@watchdog(200000)
async def test_spec_clean_unique_meets_victim(dut):
    """A CleanUnique and a back-invalidation of its line, with the CleanUnique sent 0 to 14 cycles after the
    miss that picks the victim. Whichever is active first finishes first: after the BI the CleanUnique gets
    DataE behind its SnpInvalid, otherwise it gets CompE and the BI snoops the core after it."""
    bench = await start(dut)
    outcomes = {}
    for delay in range(15):
        set_index = 0x300 + 2 * delay + (delay & 1)
        record, target = await clean_unique_meets_victim(bench, set_index, delay)
        found = bench.snoops_to(1, record.accepted - 40, target)
        invalidations = [cycle for cycle, snp in found if snp.opcode == SNP_INVALID]
        seen = [(cycle, SNP_NAMES[snp.opcode]) for cycle, snp in found]
        if record.rsp_opcode == RSP_DATA_E:
            expect(len(invalidations) == 1 and invalidations[0] < record.first_beat,
                   f"delay {delay}: DataE for {record} at {record.first_beat}, snoops of core 1 {seen}, expected "
                   "one SnpInvalid before it")
            expect(bench.l1[1].state(target) == "E", f"delay {delay}: core 1 holds line {target:#x} in "
                                                     f"{bench.l1[1].state(target)} after DataE")
        else:
            # once the CleanUnique has looked up, its line is the youngest, so the victim may be another line
            answered(record, RSP_COMP_E)
            expect(len(invalidations) <= 1 and all(cycle > record.done for cycle in invalidations),
                   f"delay {delay}: CompE for {record} at {record.done}, snoops of core 1 {seen}, expected at most "
                   "one SnpInvalid after it")
            expect(bench.l1[1].holds(target) == (not invalidations),
                   f"delay {delay}: core 1 holds line {target:#x} in {bench.l1[1].state(target)} after "
                   f"{len(invalidations)} SnpInvalid")
        expect(not bench.l1[2].holds(target), f"delay {delay}: core 2 kept line {target:#x}")
        outcomes.setdefault(RSP_NAMES[record.rsp_opcode], []).append(delay)
    bench.log.info("CleanUnique outcomes by delay: %s", outcomes)
    await bench.finish()

# PROTOCOL ERROR COUNT
STRAY_TAGS = (0x00, 0x41, 0x05, 0x7F, 0x20, 0x63, 0x11, 0x52, 0x3A, 0x4C, 0x01, 0x40)


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_protocol_error_burst(dut):
    """Protocol errors sent back to back by one core, and by all cores at once. RWZ_CNT_PROTOCOL counts every
    one of them."""
    shared = [make_line(bank, 0x0E0 + index, 0x520) for index in range(2) for bank in (0, 1)]
    fresh = [make_line(bank, 0x0F0 + index, 0x530) for index in range(4) for bank in (0, 1)]
    bench, firmware = await start_with_firmware(dut, lines=shared + fresh)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.clear_errors()

    # stray answers from one core on consecutive cycles
    for tag in STRAY_TAGS:
        bench.l1[9].stray_answer(tag, bench.cycle)
    await bench.cycles(100)
    expect(not bench.l1[9].srsp_queue, "core 9 still has stray answers unsent")
    await expect_counters(firmware, {ERR_PROTOCOL: len(STRAY_TAGS)},
                          f"after {len(STRAY_TAGS)} stray answers from core 9 back to back")
    state = decode_status(0, await firmware.read(RWZ_ERR_INFO), 0)
    expect(state["error_valid"] and state["error_class"] == ERR_PROTOCOL and state["error_core"] == 9,
           f"capture {state}, expected a protocol error of core 9")
    expect(state["error_overflow"], "the later stray answers did not set OVERFLOW")

    # reserved opcodes from one core, all queued at once across both banks
    await firmware.clear_errors()
    records = [bench.request(10, REQ_RESERVED, address) for address in fresh]
    await bench.wait_done(records)
    for record in records:
        answered(record, RSP_DATA_E)
    await bench.cycles(20)
    await expect_counters(firmware, {ERR_PROTOCOL: len(fresh)},
                          f"after {len(fresh)} reserved-opcode requests from core 10 back to back")

    # two stray answers from every core in the same cycles
    await firmware.clear_errors()
    for core in range(16):
        for tag in STRAY_TAGS[core % 6::6][:2]:
            bench.l1[core].stray_answer(tag, bench.cycle)
    await bench.cycles(100)
    await expect_counters(firmware, {ERR_PROTOCOL: 32}, "after two stray answers from each of the 16 cores")

    # stray answers of one core while both banks log reserved opcodes of the other cores in the same cycles
    await firmware.clear_errors()
    crowd = [bench.request(core, REQ_RESERVED, make_line(index & 1, 0x100 + 8 * core + index // 2, 0x540))
             for core in range(15) for index in range(8)]
    for offset, tag in enumerate(STRAY_TAGS):
        bench.l1[15].stray_answer(tag, bench.cycle + 6 + offset)
    await bench.wait_done(crowd, 6000)
    await bench.cycles(40)
    await expect_counters(firmware, {ERR_PROTOCOL: len(crowd) + len(STRAY_TAGS)},
                          f"after {len(crowd)} reserved-opcode requests of cores 0 to 14 and {len(STRAY_TAGS)} stray "
                          "answers of core 15 among their lookups")

    # one core mixes requests with its own bit set and stray answers
    for address in shared:
        await bench.acquire(11, REQ_READ_SHARED, address)
        await bench.acquire(12, REQ_READ_SHARED, address)
    await firmware.clear_errors()
    records = [bench.request(11, REQ_READ_SHARED, address) for address in shared]
    for tag in STRAY_TAGS[:4]:
        bench.l1[11].stray_answer(tag, bench.cycle)
    await bench.wait_done(records)
    for record in records:
        answered(record, RSP_DATA_S)
    await bench.cycles(40)
    await expect_counters(firmware, {ERR_PROTOCOL: len(shared) + 4},
                          f"after {len(shared)} ReadShared of lines core 11 holds and 4 stray answers, all from "
                          "core 11 at once")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_spec_reserved_answer_burst(dut):
    """Sharers answer the SnpInvalid of other cores' CleanUniques with the reserved SRSP kinds 5 to 7, first one
    core with 16 answers in a row, then eight cores with eight answers each. Every such answer is one protocol
    error and is handled as NO_COPY."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    rounds = (
        [(2, 3, [make_line(index & 1, 0x180 + index, 0x5A0) for index in range(16)])],
        [(8 + core, core, [make_line(index & 1, 0x200 + 8 * core + index, 0x5B0) for index in range(8)])
         for core in range(8)],
    )
    for pairs in rounds:
        for sharer, reader, lines in pairs:
            await bench.wait_done([bench.request(sharer, REQ_READ_SHARED, address) for address in lines])
            await bench.wait_done([bench.request(reader, REQ_READ_SHARED, address) for address in lines])
        await firmware.clear_errors()
        for sharer, _, _ in pairs:
            bench.l1[sharer].config.no_copy_kinds = (5, 6, 7)
        records = [bench.request(reader, REQ_CLEAN_UNIQUE, address) for _, reader, lines in pairs
                   for address in lines]
        await bench.wait_done(records, 6000)
        for record in records:
            answered(record, RSP_COMP_E)
        for sharer, _, _ in pairs:
            bench.l1[sharer].config.no_copy_kinds = ()
        await bench.cycles(40)
        sent = [cycle for cycle, kind, _, answer in bench.events if kind == "srsp" and answer["kind"] > 4
                and cycle >= records[0].accepted]
        await expect_counters(firmware, {ERR_PROTOCOL: len(records)},
                              f"after {len(sent)} answers of reserved kinds from cores "
                              f"{sorted(sharer for sharer, _, _ in pairs)} in cycles {min(sent)} to {max(sent)}")
    await bench.finish()


def limit_breaches(releases):
    """Releases whose first transfer was taken while four others of the core were outstanding. A WriteBack's
    first beat is taken the cycle before its last, since beat 1 is never held and the core leaves no gap."""
    first = {id(record): record.accepted - (record.opcode == REL_WRITE_BACK) for record in releases}
    breaches = 0
    for record in releases:
        start = first[id(record)]
        outstanding = sum(1 for other in releases if other is not record and first[id(other)] < start
                          and (other.done < 0 or other.done > start))
        breaches += outstanding >= 4
    return breaches


@cocotb.test()
@top_test
@watchdog(40000)
async def test_spec_release_limit_burst(dut):
    """One core sends 24 releases, first with its RSP port closed and then with RSP ready at random, beside
    stray snoop answers of its own and reserved opcodes of other cores. Every release taken while four were
    outstanding is counted, and so is every other protocol error."""
    greedy = 6
    bench = Bench(dut, seed=seed(), l1_config=L1Config())
    releaser = GreedyReleaser(greedy, bench.model, bench.checker, L1Config(), seed())
    releaser.error_lines = bench.error_lines
    bench.l1[greedy] = releaser
    await start_bench(bench)
    firmware = open_firmware(bench)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    lines = [make_line(index & 1, 0x340 + index, 0x78) for index in range(24)]
    await bench.wait_done([bench.request(greedy, REQ_READ_SHARED, address) for address in lines[:16]])
    await bench.wait_done([bench.request(greedy, REQ_READ_SHARED, address) for address in lines[16:]])
    for address in lines[::3]:
        releaser.write(address)
    await firmware.clear_errors()

    # with RSP closed no RelComp returns, so every release taken after the fourth breaks the limit
    releaser.rsp_block = True
    releases = [releaser.release(address, bench.cycle) for address in lines]
    strays = STRAY_TAGS[:6]
    for offset, tag in enumerate(strays):
        releaser.stray_answer(tag, bench.cycle + 2 * offset)
    await bench.cycles(300)
    taken = sum(1 for record in releases if record.accepted >= 0)
    count = await protocol_count(firmware)
    expect(taken > 4, f"only {taken} releases taken with RSP closed, so none broke the limit")
    expect(count == taken - 4 + len(strays),
           f"RWZ_CNT_PROTOCOL {count} after {taken} releases taken with no RelComp and {len(strays)} stray "
           f"answers, all from core {greedy}, expected {taken - 4 + len(strays)}")

    # RelComps trickle back while both banks log reserved opcodes of other cores
    crowd = [bench.request(core, REQ_RESERVED, make_line(index & 1, 0x100 + 8 * core + index // 2, 0x540))
             for core in range(6) for index in range(8)]
    releaser.rsp_block = False
    releaser.config.rsp_ready = 0.3
    await bench.wait_done(releases + crowd, 6000)
    releaser.config.rsp_ready = 1.0
    await bench.cycles(20)
    breaches = limit_breaches(releases)
    later = await protocol_count(firmware)
    bench.log.info("%d releases taken with RSP closed, %d of all 24 broke the limit, counter %d then %d", taken,
                   breaches, count, later)
    expect(later == breaches + len(strays) + len(crowd),
           f"RWZ_CNT_PROTOCOL {later} once all releases completed, expected {breaches} releases taken while four "
           f"were outstanding, {len(strays)} stray answers and {len(crowd)} reserved opcodes")
    await bench.finish()


# REQUESTER BIT ALREADY SET
@cocotb.test()
@top_test
@watchdog(40000)
async def test_spec_read_with_own_bit_set(dut):
    """Requests from a core that already holds the line are served as if its bit were clear and never snoop it,
    including the owner-skipped rows where the requester is the recorded owner."""
    address = make_line(0, 0x2A1, 0x611)
    bench, firmware = await start_with_firmware(dut, lines=[address])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.clear_errors()

    # the sole owner reads again: owner skipped, DataS from memory, line no longer owned
    answered(await bench.acquire(5, REQ_READ_UNIQUE, address), RSP_DATA_E)
    mark = bench.cycle
    record = await bench.acquire(5, REQ_READ_SHARED, address)
    answered(record, RSP_DATA_S)
    expect(not snoops(bench, address, mark), f"snoops for the owner's own ReadShared: "
                                             f"{describe(snoops(bench, address, mark))}")
    # core 5's miss filled the line into the slice, so a node with the slice serves it from there
    expected = await filled_line_reads(bench)
    expect(len(reads(bench, address, mark)) == expected, f"{len(reads(bench, address, mark))} reads, expected "
                                                         f"{expected}")

    # the line is not owned any more, so another reader snoops nobody
    mark = bench.cycle
    answered(await bench.acquire(6, REQ_READ_SHARED, address), RSP_DATA_S)
    expect(not snoops(bench, address, mark), f"snoops for a ReadShared of a line that is not owned: "
                                             f"{describe(snoops(bench, address, mark))}")

    # a sharer asks for ownership with its bit set: only the other sharer is invalidated
    mark = bench.cycle
    answered(await bench.acquire(5, REQ_READ_UNIQUE, address), RSP_DATA_E)
    found = snoops(bench, address, mark)
    expect([(core, opcode) for _, core, opcode in found] == [(6, SNP_INVALID)],
           f"expected SnpInvalid to core 6 alone, saw {describe(found)}")

    # the sole owner asks again: owner skipped, DataE, no snoop
    mark = bench.cycle
    answered(await bench.acquire(5, REQ_READ_UNIQUE, address), RSP_DATA_E)
    expect(not snoops(bench, address, mark), f"snoops for the owner's own ReadUnique: "
                                             f"{describe(snoops(bench, address, mark))}")

    # the owner skipped is still the owner, so another reader snoops it
    mark = bench.cycle
    answered(await bench.acquire(7, REQ_READ_SHARED, address), RSP_DATA_S)
    found = snoops(bench, address, mark)
    expect([(core, opcode) for _, core, opcode in found] == [(5, SNP_SHARED)],
           f"expected SnpShared to core 5, saw {describe(found)}")
    await bench.cycles(20)
    await expect_counters(firmware, {ERR_PROTOCOL: 3}, "after three requests with the requester's bit set")
    await bench.finish()


# MODE WRITE AMONG REQUESTS
async def write_access_cycles(bench, offset, found):
    """Cycles in which an APB write to the register completes, counted as the bench counts REQ transfers."""
    dut = bench.dut
    while True:
        await FallingEdge(dut.clk)
        await ReadOnly()
        if (int(dut.apb_psel.value) and int(dut.apb_penable.value) and int(dut.apb_pready.value)
                and int(dut.apb_pwrite.value) and int(dut.apb_paddr.value) == offset):
            found.append(bench.cycle)


@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_mode_write_meets_requests(dut):
    """ReadShareds of lines owned by a core of another domain are sent one per cycle around a write of
    RWZ_MODE. A request whose REQ transfer comes two or more cycles after the write's access cycle is looked up
    under the new mode, and every lookup logs one domain violation in either mode."""
    owner, readers = 3, (0, 1, 2)
    rounds = [(strict, [make_line(index & 1, 0x3A0 + 16 * strict + index, 0x7A0) for index in range(12)])
              for strict in (1, 0)]
    bench, firmware = await start_with_firmware(dut, lines=[a for _, lines in rounds for a in lines])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.domain_move(owner, 1)
    for _, lines in rounds:
        await bench.wait_done([bench.request(owner, REQ_READ_UNIQUE, address) for address in lines])
    await firmware.clear_errors()

    for strict, lines in rounds:
        writes = []
        watcher = cocotb.start_soon(write_access_cycles(bench, RWZ_MODE, writes))
        writer = cocotb.start_soon(firmware.mode(strict))
        records = []
        for index, address in enumerate(lines):
            records.append(bench.request(readers[index % len(readers)], REQ_READ_SHARED, address))
            await bench.cycles(1)
        await writer
        await bench.wait_done(records)
        watcher.cancel()
        expect(len(writes) == 1, f"saw {len(writes)} completed writes of RWZ_MODE, expected one")
        access = writes[0]
        late = [record for record in records if record.accepted - access >= 2]
        expect(late and len(late) < len(records), f"REQ transfers at {[r.accepted for r in records]} do not "
                                                   f"straddle the RWZ_MODE write at cycle {access}")
        for record in late:
            found = [(cycle, snp.opcode) for cycle, snp in bench.snoops_to(owner, record.accepted, record.line)]
            wanted = [SNP_SHARED] if strict else []
            expect([opcode for _, opcode in found] == wanted,
                   f"{record} sent at cycle {record.accepted}, {record.accepted - access} cycles after the write of "
                   f"strict={strict}: owner core {owner} got {[SNP_NAMES[o] for _, o in found]}, expected "
                   f"{[SNP_NAMES[o] for o in wanted]}")
            answered(record, RSP_DATA_S)
        bench.log.info("strict=%d written at cycle %d, requests at %s", strict, access,
                       [record.accepted for record in records])
    await bench.cycles(20)
    total = sum(len(lines) for _, lines in rounds)
    await expect_counters(firmware, {ERR_DOMAIN: total}, f"after {total} ReadShareds of lines owned out of domain")
    await firmware.mode(0)
    await bench.finish()

# SNOOP BEHIND AN EARLIER RESPONSE
@cocotb.test()
@top_test
@watchdog(40000)
async def test_spec_snoop_waits_for_last_beat(dut):
    """A core's response for a line is held at its RSP port, once before the first beat and once between the
    beats, while another core asks for the line. The snoop may reach the first core only after it has taken the
    last transfer of its response."""
    bench = await start(dut)
    holder, other = 3, 8
    index = 0
    for opcode, hold_between in ((REQ_READ_UNIQUE, False), (REQ_READ_UNIQUE, True), (REQ_READ_SHARED, True),
                                 (REQ_CLEAN_UNIQUE, False)):
        address = make_line(index & 1, 0x150 + index, 0x44)
        index += 1
        holder_l1 = bench.l1[holder]
        if opcode == REQ_CLEAN_UNIQUE:
            await bench.acquire(holder, REQ_READ_SHARED, address)
            await bench.acquire(other + 1, REQ_READ_SHARED, address)

        # RSP of the holder closes before its response or after the first beat
        record = bench.request(holder, opcode, address)
        holding = [True]

        def hold(cycle, record=record, between=hold_between, holding=holding, l1=holder_l1):
            if holding[0] and (not between or record.first_beat >= 0):
                l1.rsp_ready_now = False

        bench.cycle_hooks.append(hold)
        if hold_between:
            await bench.wait_until(lambda: record.first_beat >= 0, 3000, f"the first beat for {record}")
        await bench.cycles(150)
        contender = bench.request(other, REQ_READ_UNIQUE, address)
        await bench.cycles(200)
        early = bench.snoops_to(holder, record.accepted, address)
        expect(not early, f"{SNP_NAMES[early[0][1].opcode] if early else ''} of line {address:#x} reached core "
                          f"{holder} at cycle {early[0][0] if early else 0} while its response was held")
        expect(contender.done < 0, f"{contender} completed while {record} was held at the RSP port")
        holding[0] = False
        bench.cycle_hooks.remove(hold)
        await bench.wait_done([record, contender])
        late = bench.snoops_to(holder, record.accepted, address)
        expect(late and late[0][0] > record.done,
               f"core {holder} snooped at {[cycle for cycle, _ in late]} for line {address:#x}, response taken "
               f"at {record.done}")
        answered(record, RSP_COMP_E if opcode == REQ_CLEAN_UNIQUE else RSP_DATA_E)
        answered(contender, RSP_DATA_E)
    await bench.finish()


# RELEASES THAT CROSS INVALIDATIONS
@cocotb.test()
@top_test
@watchdog(60000)
async def test_spec_crossings_log_nothing(dut):
    """Releases that cross a request's snoop or a back-invalidation find their bit cleared or the line gone.
    Each gets its RelComp, and no error is logged."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.clear_errors()

    # WriteBacks of an owner crossing a request's snoop, in the three orders at the owner
    index = 0
    for opcode in (REQ_READ_SHARED, REQ_READ_UNIQUE):
        for snoop_offset, relcomp_hold in ((150, 0), (0, 120), (0, 0)):
            await crossing(bench, make_line(index & 1, 0x260 + index, 0x71), opcode, snoop_offset, relcomp_hold)
            index += 1

    # Evicts of a sharer crossing another core's ReadUnique, with RelComp before and after the snoop
    for index, snoop_first in enumerate((False, True)):
        address = make_line(1, 0x270 + index, 0x72)
        for core in (1, 2):
            await bench.acquire(core, REQ_READ_SHARED, address)
        sharer = bench.l1[1]
        sharer.snp_block = True
        record = bench.request(3, REQ_READ_UNIQUE, address)
        await bench.cycles(30)
        sharer.rsp_block = snoop_first
        release = bench.release(1, address)
        if snoop_first:
            await bench.cycles(20)
        else:
            await bench.wait_done([release])
        sharer.snp_block = False
        await bench.cycles(40)
        sharer.rsp_block = False
        await bench.wait_done([record, release])
        answered(record, RSP_DATA_E)
        given = [answer["kind"] for cycle, kind, core, answer in bench.events
                 if kind == "srsp" and core == 1 and answer["line"] == address and cycle >= record.accepted]
        expected = [SRSP_RELEASE_PENDING] if snoop_first else [SRSP_NO_COPY]
        expect(given == expected, f"core 1 answered {given} for line {address:#x}, expected {expected}")

    # Evicts and WriteBacks of a full set crossing the victim's back-invalidation
    set_index = 0x280
    lines = [make_line(0, set_index, 0x400 + way) for way in range(16)]
    await bench.wait_done([bench.request(core, REQ_READ_UNIQUE, a) for core, a in enumerate(lines)])
    for core, a in enumerate(lines):
        if core % 2:
            bench.l1[core].write(a)
    for l1 in bench.l1:
        l1.snp_block = True
    newcomer = bench.request(0, REQ_READ_SHARED, make_line(0, set_index, 0x500))
    await bench.cycles(4)
    releases = [bench.release(core, a) for core, a in enumerate(lines)]
    await bench.cycles(20)
    for l1 in bench.l1:
        l1.snp_block = False
    await bench.wait_done([newcomer] + releases)
    answered(newcomer, RSP_DATA_E)

    await bench.cycles(40)
    await expect_counters(firmware, {}, "after releases that crossed snoops and a back-invalidation")
    state = decode_status(0, await firmware.read(RWZ_ERR_INFO), 0)
    expect(not state["error_valid"], f"an error was captured: {state}")
    await bench.finish()


# RESET IN THE MIDDLE OF A SWEEP
@cocotb.test()
@top_test
@watchdog(150000)
async def test_spec_reset_mid_sweep_forgets_lines(dut):
    """Reset asserted at several points of a MOVE and of a clean-invalidate while the swept core holds 64 lines.
    After the init walk every line is a miss: the first reader gets DataE with no snoop, and the second gets
    DataS after a SnpShared to the first."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    round_index = 0
    for kind, offsets in (("move", (10, 60, 300, 1200, 1900)), ("clean_inv", (30, 900, 1700))):
        for offset in offsets:
            lines = [make_line(index & 1, (97 * index + 13 * round_index) & 0x3FF, 0x800 + round_index)
                     for index in range(64)]
            round_index += 1
            for first in range(0, len(lines), 16):
                await bench.wait_done([bench.request(5, REQ_READ_UNIQUE, address)
                                       for address in lines[first:first + 16]], 6000)
            for address in lines[::2]:
                bench.l1[5].write(address)
            if kind == "move":
                await firmware.stage_move(5, 1)
                value = move_word()
            else:
                value = await firmware.stage_maint("clean_inv", "core", 5)
            await firmware.issue(value)
            await bench.cycles(offset)
            busy = await firmware.read(RWZ_STATUS) & 1
            expect(busy, f"{kind} had finished {offset} cycles after the command write, before the reset")
            await bench.reset(6)
            await bench.cycles(INIT_WALK_CYCLES + 10)

            mark = bench.cycle
            for first in range(0, len(lines), 16):
                part = lines[first:first + 16]
                readers = [bench.request(8, REQ_READ_SHARED, address) for address in part]
                await bench.wait_done(readers, 6000)
                for record in readers:
                    answered(record, RSP_DATA_E)
                sharers = [bench.request(9, REQ_READ_SHARED, address) for address in part]
                await bench.wait_done(sharers, 6000)
                for record in sharers:
                    answered(record, RSP_DATA_S)
            for address in lines:
                found = [(core, opcode) for _, core, opcode in snoops(bench, address, mark)]
                expect(found == [(8, SNP_SHARED)], f"{kind} reset after {offset} cycles: snoops of line "
                                                   f"{address:#x} {describe(snoops(bench, address, mark))}, "
                                                   "expected one SnpShared to core 8")
            for core in (8, 9):
                bench.l1[core].config.capacity = 0
            await bench.wait_until(lambda: not bench.l1[8].lines and not bench.l1[9].lines and bench.idle(), 6000,
                                   "cores 8 and 9 to release their lines")
            for core in (8, 9):
                bench.l1[core].config.capacity = 1024
    await bench.finish()
