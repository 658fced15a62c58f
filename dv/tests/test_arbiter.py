import random

import cocotb

from common import expect, seed, start, top_test, watchdog
from env.bench import _u
from env.bypass import INCR, make_burst
from env.channels import NUM_CORES, REQ_READ_SHARED, make_line
from test_bypass import WINDOW, WINDOW_SIZE, open_window
from test_bypass import start as start_bypass

TRACKER_ENTRIES = 64            # per bank, the specification's geometry table
QUEUE_DEPTH = 4                 # requests per core and bank
GRANT_ROUND = 17                # one grant in every 17 for each core and for the bypass pieces

# AR of an unloaded miss comes 5 cycles after its REQ transfer, so a request is taken to compete from that
# cycle on when its times are counted on the AR channel
MISS_AR_CYCLES = 5
# The specification gives no time from a bypass AR transfer to its piece reaching the arbiter, so a piece is
# taken to compete only 20 cycles after its burst's AR transfer.
BYPASS_CUT_CYCLES = 20


@cocotb.test()
@top_test
@watchdog(40000)
async def test_tracker_credit_holds_grants(dut):
    """Every core sends ten misses to bank 0 against a memory that answers 1,000 cycles after AR. The bank
    admits no more requests than it has tracker entries, each core's queue still fills to its depth, and no
    further request is admitted until a response frees an entry."""
    latency = 1000
    per_core = 10
    bench = await start(dut, latency=latency)
    records = []
    for core in range(NUM_CORES):
        for index in range(per_core):
            records.append(bench.request(core, REQ_READ_SHARED, make_line(0, 0x20 + core * per_core + index, 0x155)))
    owner = {record.line: record for record in records}

    # SATURATED
    await bench.wait_until(lambda: any(record.accepted >= 0 for record in records), 2000, "the first REQ transfer")
    first = min(record.accepted for record in records if record.accepted >= 0)
    await bench.cycles(400)
    snapshot = bench.cycle
    ready = _u(dut.node_core_req_ready)
    admitted = [owner[line] for cycle, bank, line in bench.ar_starts if bank == 0]
    credits = len(admitted)
    last_grant = max((cycle for cycle, bank, _ in bench.ar_starts), default=-1)
    bench.log.info("%d requests admitted to bank 0 by cycle %d, last AR at %d, first REQ transfer at %d",
                   credits, snapshot, last_grant, first)
    bench.metric("bank_credits_saturated", credits, f"<={TRACKER_ENTRIES}")
    expect(not any(record.done >= 0 for record in records), "a response came before memory answered")
    expect(all(bank == 0 for _, bank, _ in bench.ar_starts), "a read left on bank 1")
    expect(0 < credits <= TRACKER_ENTRIES, f"{credits} requests admitted to bank 0 with no response sent, the bank has "
                                           f"{TRACKER_ENTRIES} tracker entries")
    expect(last_grant < snapshot - 200, f"reads still started at cycle {last_grant}, {snapshot - last_grant} cycles "
                                        "before the check, so the bank did not saturate")
    accepted_total = 0
    for core in range(NUM_CORES):
        mine = [record for record in records if record.core == core]
        accepted = sum(record.accepted >= 0 for record in mine)
        granted = sum(record.core == core for record in admitted)
        queued = accepted - granted
        accepted_total += accepted
        expect(0 <= queued <= QUEUE_DEPTH, f"core {core} has {accepted} requests accepted and {granted} admitted, "
                                           f"so {queued} queued, queue depth {QUEUE_DEPTH}")
        if accepted < per_core:
            expect(queued == QUEUE_DEPTH, f"core {core} still has {per_core - accepted} requests to send but only "
                                          f"{queued} queued for bank 0 at cycle {snapshot}")
            expect(not ready >> core & 1, f"REQ ready of core {core} is high with its bank 0 queue full")
    expect(accepted_total == credits + NUM_CORES * QUEUE_DEPTH,
           f"{accepted_total} requests accepted, {credits} admitted plus {NUM_CORES} full queues of {QUEUE_DEPTH}")

    # FREED ONE BY ONE
    await bench.wait_done(records, 8 * latency)
    reads = sorted(cycle for cycle, bank, _ in bench.ar_starts if bank == 0)
    completions = sorted(record.done for record in records)
    expect(len(reads) == len(records), f"{len(reads)} reads for {len(records)} misses")
    worst = 0
    for index, cycle in enumerate(reads):
        freed = sum(done < cycle for done in completions)
        in_flight = index + 1 - freed
        worst = max(worst, in_flight)
        expect(in_flight <= credits, f"read {index} at cycle {cycle} makes {in_flight} requests of bank 0 admitted "
                                     f"with {freed} responses completed, more than the {credits} it admitted when "
                                     "saturated")
    first_after = reads[credits] if len(reads) > credits else -1
    bench.log.info("first read after saturation at cycle %d, first response completed at %d, most in flight %d",
                   first_after, completions[0], worst)
    expect(first_after > completions[0], f"a request was admitted at cycle {first_after - MISS_AR_CYCLES + 1} or "
                                         f"earlier, before the first response completed at {completions[0]}")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_arbiter_grant_bound(dut):
    """All 16 cores keep their bank 0 queues full of misses and the bypass port keeps line reads of bank 0
    waiting, against an 80-cycle memory. Reads leave bank 0 in the order of their grants, so the AR channel
    shows that each core gets a grant in every 17 while it waits."""
    bench = await start_bypass(dut)
    rng = random.Random(seed() * 31 + 17)
    await open_window(bench, 0, WINDOW, WINDOW_SIZE)
    per_core = 40
    lines = {core: [make_line(0, 0x40 + index, 0x200 + core) for index in range(per_core)]
             for core in range(NUM_CORES)}
    records = {core: [] for core in range(NUM_CORES)}
    source = {line: core for core, owned in lines.items() for line in owned}

    def feed(cycle):
        for core in range(NUM_CORES):
            mine = records[core]
            while len(mine) < per_core and bench.l1[core].can_request(lines[core][len(mine)]):
                mine.append(bench.request(core, REQ_READ_SHARED, lines[core][len(mine)]))

    bypass_lines = [WINDOW // 64 + 2 * index for index in range(WINDOW_SIZE // 128)]
    bursts = []

    async def dma():
        cursor = 0
        while any(len(mine) < per_core or any(r.done < 0 for r in mine) for mine in records.values()):
            open_bursts = [burst for burst in bursts if burst.done < 0]
            if len(open_bursts) < 10 and cursor < len(bypass_lines):
                burst = make_burst(rng, False, bypass_lines[cursor] * 64, 2, 5, INCR)
                cursor += 1
                bench.start_burst(burst)
                bursts.append(burst)
            await bench.cycles(1)

    start_cycle = bench.cycle
    bench.cycle_hooks.append(feed)
    streamer = cocotb.start_soon(dma())
    await bench.wait_until(lambda: all(len(mine) == per_core for mine in records.values())
                           and all(r.done >= 0 for mine in records.values() for r in mine), 20000,
                           "every core's misses to complete")
    bench.cycle_hooks.remove(feed)
    await streamer
    await bench.wait_bypass_idle(6000)

    order = [(cycle, source.get(line, "bypass" if line in set(bypass_lines) else "other"))
             for cycle, bank, line in bench.ar_starts if bank == 0 and cycle >= start_cycle]
    expect(all(who != "other" for _, who in order), "a read of bank 0 that no source sent")
    by_line = {record.line: record for mine in records.values() for record in mine}
    cycles_of = {core: [cycle for cycle, who in order if who == core] for core in range(NUM_CORES)}
    worst = (0, None)
    for core in range(NUM_CORES):
        ar_cycles = cycles_of[core]
        expect(len(ar_cycles) == per_core, f"core {core}: {len(ar_cycles)} reads for {per_core} misses")
        expect([line for cycle, bank, line in bench.ar_starts if source.get(line) == core] == lines[core],
               f"core {core}: reads left out of the order the core sent its requests")
        for index, ar_cycle in enumerate(ar_cycles):
            waiting_from = by_line[lines[core][index]].accepted + MISS_AR_CYCLES
            if index:
                waiting_from = max(waiting_from, ar_cycles[index - 1] + 1)
            others = sum(waiting_from <= cycle < ar_cycle and who != core for cycle, who in order)
            if others > worst[0]:
                worst = (others, (core, index, waiting_from, ar_cycle))
            expect(others < GRANT_ROUND, f"core {core}: its request for line {lines[core][index]:#x} waited from AR "
                                         f"time {waiting_from} to its read at {ar_cycle} while {others} other "
                                         f"grants went out, more than {GRANT_ROUND - 1}")
    bypass_reads = [(cycle, line) for cycle, bank, line in bench.ar_starts
                    if bank == 0 and cycle >= start_cycle and source.get(line) is None]
    taken = {burst.addr // 64: burst.accepted for burst in bursts}
    gaps = []
    for (previous, _), (current, line) in zip(bypass_reads, bypass_reads[1:]):
        waiting_from = max(previous + 1, taken[line] + BYPASS_CUT_CYCLES)
        others = sum(waiting_from <= cycle < current and who != "bypass" for cycle, who in order)
        gaps.append(others)
        expect(others < GRANT_ROUND, f"the bypass piece of line {line:#x} waited from AR time {waiting_from} to its "
                                     f"read at {current} while {others} core grants went out")
    bench.log.info("bank 0 granted %d reads, %d of them bypass pieces; most other grants while a core waited %d "
                   "(core, request, from, read: %s); most core grants between two bypass reads %d",
                   len(order), len(bypass_reads), worst[0], worst[1], max(gaps, default=0))
    bench.metric("arbiter_other_grants_while_core_waits", worst[0], f"<={GRANT_ROUND - 1}")
    expect(len(bypass_reads) >= per_core // 2, f"only {len(bypass_reads)} bypass pieces were granted, so the bypass "
                                               "did not compete")
    await bench.finish()
