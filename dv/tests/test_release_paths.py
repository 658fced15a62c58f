import cocotb

from common import allocation_off, expect, start, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import (
    NUM_CORES, REL_WRITE_BACK, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, SRSP_DATA_SHARED, make_line,
)

LINES_PER_CORE = 6
SLOW_MEMORY = 400       # cycles from AR to R and from the last W beat to B
WRITE_IDS = 64          # six-bit AXI IDs, one per writeback buffer slot
WRITER_IDS = 62         # the two other slots are kept for the slice's victims and maintenance writes
STUCK_MEMORY = 1000     # long enough that every tracker entry of bank 0 waits on a read
ANSWER_DELAY = 300
SUNK_CYCLES = 40


@cocotb.test()
@top_test
@watchdog(60000)
async def test_writeback_buffer_full(dut):
    """WriteBacks of 96 dirty lines of one bank against slow B responses. The writeback buffer fills, the
    releases wait for slots, and every write lands once, ahead of the later reads of its line."""
    owned = {core: [make_line(0, 0x100 + LINES_PER_CORE * core + index, 0x300) for index in range(LINES_PER_CORE)]
             for core in range(NUM_CORES)}
    every = [address for lines in owned.values() for address in lines]
    bench = await start(dut, lines=every, latency=SLOW_MEMORY, rsp_ready=1.0, stall_start=0.0)
    await bench.cycles(INIT_WALK_CYCLES + 20)

    # WriteBacks that hit or allocate stay in the slice, so allocation is disabled to send them to memory
    await allocation_off(bench)

    records = [bench.request(core, REQ_READ_UNIQUE, address) for core, lines in owned.items() for address in lines]
    await bench.wait_done(records, 8000)
    for core, lines in owned.items():
        for address in lines:
            bench.l1[core].write(address)

    # peak of writes between AW and B on bank 0
    peak = {"open": 0, "cycle": 0}

    def watch(cycle):
        count = len(bench.writes_open[0])
        if count > peak["open"]:
            peak.update(open=count, cycle=cycle)

    bench.cycle_hooks.append(watch)
    releases = []
    waiting = {core: list(lines) for core, lines in owned.items()}
    start_cycle = bench.cycle
    while any(waiting.values()) and bench.cycle < start_cycle + 20000:
        for core, lines in waiting.items():
            while lines and bench.l1[core].can_release(lines[0]):
                releases.append(bench.release(core, lines.pop(0)))
        await bench.cycles(1)
    expect(not any(waiting.values()), "WriteBacks could not all be sent")
    expect(all(r.opcode == REL_WRITE_BACK for r in releases), "a release of a dirty line was not a WriteBack")
    await bench.wait_done(releases, 12000)
    bench.cycle_hooks.remove(watch)
    last_relcomp = max(r.done for r in releases)
    bench.log.info("%d WriteBacks from cycle %d, last RelComp at %d, peak of %d writes open at cycle %d",
                   len(releases), start_cycle, last_relcomp, peak["open"], peak["cycle"])
    expect(peak["open"] <= WRITE_IDS, f"{peak['open']} writes open on mem0, more than its {WRITE_IDS} IDs")
    expect(peak["open"] >= WRITER_IDS, f"at most {peak['open']} writes were open on mem0, so the writeback buffer "
                                       "never filled and the case was not reached")
    expect(last_relcomp - start_cycle > SLOW_MEMORY, "every RelComp came before the first B, so no release waited "
                                                     "for a slot")

    # reads of the written lines, some while their writes may still wait for B
    readers = [bench.request((core + 1) % NUM_CORES, REQ_READ_SHARED, lines[-1]) for core, lines in owned.items()]
    await bench.wait_done(readers, 4000)
    for record in readers:
        expect(record.rsp_opcode == RSP_DATA_E, f"{record} got opcode {record.rsp_opcode}, expected DataE")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_releases_sunk_with_tracker_full(dut):
    """Every tracker entry of bank 0 waits on a slow read and every core queue for it is full. A snoop answer
    with dirty data and WriteBacks of bank 0 lines must still be taken, and their response and RelComps must
    come back before any read returns."""
    owner, reader, releaser = 2, 3, 4
    snooped = make_line(0, 0x10, 0x350)
    dirty = [make_line(0, 0x11 + index, 0x350) for index in range(4)]
    misses = {core: [make_line(0, 0x200 + 10 * core + index, 0x360) for index in range(10)]
              for core in range(NUM_CORES) if core not in (owner, reader, releaser)}
    every = [snooped] + dirty + [address for lines in misses.values() for address in lines]
    bench = await start(dut, lines=every, latency=80, rsp_ready=1.0, stall_start=0.0)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await bench.acquire(owner, REQ_READ_UNIQUE, snooped)
    bench.l1[owner].write(snooped)
    for address in dirty:
        await bench.acquire(releaser, REQ_READ_UNIQUE, address)
        bench.l1[releaser].write(address)
    for memory in bench.mems:
        memory.read_if.latency = STUCK_MEMORY

    # the snooping request goes first, its answer comes once the bank is full
    bench.l1[owner].config.srsp_delay = (ANSWER_DELAY, ANSWER_DELAY)
    shared = bench.request(reader, REQ_READ_SHARED, snooped)
    await bench.wait_until(lambda: shared.accepted >= 0, 200, "the ReadShared of the owned line")
    flood = [bench.request(core, REQ_READ_SHARED, address) for core, lines in misses.items() for address in lines]
    await bench.cycles(ANSWER_DELAY // 2)
    admitted = sum(1 for cycle, bank, _ in bench.ar_starts if bank == 0 and cycle > shared.accepted)
    waiting = sum(1 for record in flood if record.accepted < 0)
    bench.log.info("bank 0: %d reads out, %d requests not yet accepted", admitted, waiting)
    expect(waiting > 0, "every flood request was accepted, so the bank never filled and the case was not reached")

    released = bench.cycle
    releases = [bench.release(releaser, address) for address in dirty]
    await bench.wait_done(releases + [shared], 2 * ANSWER_DELAY)
    answers = [(cycle, item) for cycle, kind, core, item in bench.events
               if kind == "srsp" and core == owner and item.get("line") == snooped]
    expect(len(answers) == 1 and answers[0][1]["kind"] == SRSP_DATA_SHARED,
           f"owner answers {[item['kind'] for _, item in answers]}, expected one with dirty data kept shared")
    offered = answers[0][1]["cycle"] + 1 + ANSWER_DELAY
    taken = answers[0][0] - offered
    first_data = min((record.first_beat for record in flood if record.first_beat >= 0), default=-1)
    bench.log.info("answer offered at %d taken %d cycles later, ReadShared done at %d, releases done at %s, "
                   "first flood data at %d", offered, taken, shared.done, [r.done for r in releases], first_data)
    expect(taken <= SUNK_CYCLES, f"the dirty snoop answer waited {taken} cycles with the bank full")
    for record in releases:
        expect(record.accepted - released <= SUNK_CYCLES, f"{record} waited {record.accepted - released} cycles "
                                                          "with the bank full")
    expect(shared.rsp_opcode == RSP_DATA_S, f"{shared} got opcode {shared.rsp_opcode}, expected DataS")
    latest = max(record.done for record in releases + [shared])
    expect(first_data < 0 or latest < first_data, f"a RelComp or the snooped response came at {latest}, after the "
                                                  f"first read data at {first_data}")
    for memory in bench.mems:
        memory.read_if.latency = 80
    await bench.wait_done(flood, 4 * STUCK_MEMORY)
    await bench.finish()
