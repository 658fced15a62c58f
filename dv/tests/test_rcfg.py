import logging
import random

import cocotb
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.constants import AxiResp

from common import describe, expect, seed, snoops, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import (
    REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, RSP_NAMES, SNP_INVALID, SRSP_RELEASE_PENDING, line_set,
    make_line,
)
from env.firmware import ALL_CORES, ERR_BYPASS_DECODE, PAGE_SHIFT, RWZ_SHADOW_WIN_BASE
from env.l1_model import L1Config
from rcfg_checks import DomainPools, expect_no_lines, invalidated_after, move_word, window_word

MOVING = 5


async def shared_by(bench, address, cores):
    for core in cores:
        await bench.acquire(core, REQ_READ_SHARED, address)


@cocotb.test()
@top_test
@watchdog(40000)
async def test_move_read_unique_waits_for_snoops(dut):
    """MOVE issued while the moving core's ReadUnique waits for the answers of three sharers."""
    address = make_line(0, 0x0A0, 0x51)
    bench, firmware = await start_with_firmware(dut, lines=[address])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await shared_by(bench, address, (1, 2, 3))
    for core in (1, 2, 3):
        bench.l1[core].snp_block = True
    record = bench.request(MOVING, REQ_READ_UNIQUE, address)
    await bench.cycles(40)
    expect(record.accepted >= 0 and record.done < 0, f"{record} not waiting for its snoops")
    await firmware.stage_move(MOVING, 1)
    expect_no_lines(bench, [MOVING], "MOVE of core 5")
    written = await firmware.issue(move_word())
    await bench.cycles(300)
    expect(not bench.irq_rises or bench.irq_rises[-1] < written, "MOVE finished while the moving core's "
                                                                 "ReadUnique still waited for its snoops")
    expect(record.done < 0, f"{record} completed with its sharers' SNP ports closed")
    for core in (1, 2, 3):
        bench.l1[core].snp_block = False
        await bench.cycles(11)
    done = await firmware.wait_command(move_word())
    expect(0 <= record.done < done, f"{record} done at {record.done}, MOVE done at {done}: the request must "
                                    "complete under the old masks before the swap")
    expect(record.rsp_opcode == RSP_DATA_E, f"{record} got {RSP_NAMES.get(record.rsp_opcode)}")
    found = {core for _, core, opcode in snoops(bench, address, record.accepted) if opcode == SNP_INVALID}
    expect({1, 2, 3, MOVING} <= found, f"snoops of the line: {describe(snoops(bench, address, record.accepted))}, "
                                       "expected SnpInvalid to cores 1, 2, 3 and then to the moving core")
    expect(invalidated_after(bench, MOVING, address, record.done), "the moving core's new line was not swept "
                                                                   "after its response")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(40000)
async def test_move_while_moving_core_snooped(dut):
    """MOVE of a core whose SNP port holds a SnpShared of another core's ReadShared."""
    address = make_line(1, 0x0A1, 0x52)
    bench, firmware = await start_with_firmware(dut, lines=[address])
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await bench.acquire(MOVING, REQ_READ_UNIQUE, address)
    bench.l1[MOVING].write(address, 0x1234)
    bench.l1[MOVING].snp_block = True
    record = bench.request(6, REQ_READ_SHARED, address)
    await bench.cycles(40)
    expect_no_lines(bench, [MOVING], "MOVE of core 5")
    await firmware.stage_move(MOVING, 3)
    written = await firmware.issue(move_word())
    await bench.cycles(300)
    expect(not bench.irq_rises or bench.irq_rises[-1] < written, "MOVE finished while a snoop to the moving core "
                                                                 "was still unanswered")
    bench.l1[MOVING].snp_block = False
    done = await firmware.wait_command(move_word())
    await bench.wait_done([record])
    expect(record.rsp_opcode == RSP_DATA_S and record.data == 0x1234,
           f"{record} got {RSP_NAMES.get(record.rsp_opcode)}, expected DataS with the moving core's data")
    expect(record.done < done + 100, f"{record} done at {record.done} long after the MOVE at {done}")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_dr8_set_full_during_move(dut):
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    full_set = [make_line(0, 0x1A0, 0x100 + way) for way in range(16)]
    await bench.wait_done([bench.request(way, REQ_READ_SHARED, address) for way, address in enumerate(full_set)])
    await bench.wait_done([bench.request((way + 7) % 16, REQ_READ_SHARED, address)
                           for way, address in enumerate(full_set)])
    # other cores keep the tracker near full while the moving core misses into the full set
    background = []
    for core in range(16):
        if core == MOVING:
            continue
        for index in range(12):
            background.append(bench.request(core, REQ_READ_UNIQUE, make_line(0, 0x200 + index, 0x40 + core)))
    parked = [bench.request(MOVING, REQ_READ_SHARED, make_line(0, 0x1A0, 0x300 + index)) for index in range(4)]
    await bench.cycles(4)
    await firmware.stage_move(MOVING, 1)
    expect_no_lines(bench, [MOVING], "MOVE of core 5")
    written = await firmware.issue(move_word())
    done = await firmware.wait_command(move_word(), timeout=20000)
    bench.log.info("MOVE took %d cycles", done - written)
    bench.metric("dr8_move_cycles", done - written, " none")
    expect(all(0 <= r.done < done for r in parked), "MOVE finished before the moving core's requests drained: "
                                                    + ", ".join(f"{r} done {r.done}" for r in parked))
    await bench.wait_done(background, 20000)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(150000)
async def test_move_writeback_crossing_sweep_bi(dut):
    """WriteBacks of dirty lines timed around the sweep's BI of the same line, for MOVE, clean-invalidate and
    clean by core."""
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    rng = random.Random(seed() + 7)
    cases = (("move", 5), ("clean_inv", 7), ("clean", 8))
    for kind, core in cases:
        l1 = bench.l1[core]
        l1.config.srsp_delay = (0, 12)
        lines = [make_line(bank, 24 * step + 11, 0x600 + core * 4 + copy)
                 for step in range(40) for bank in (0, 1) for copy in range(3)]
        for index in range(0, len(lines), 16):
            await bench.wait_done([bench.request(core, REQ_READ_UNIQUE, a) for a in lines[index:index + 16]], 6000)
        for address in lines:
            l1.write(address)
        # the first sweep snoops wait at the core's closed SNP port while the core writes those lines back
        # with its RelComps held, so the snoops find the releases pending
        l1.snp_block = True
        l1.rsp_block = True
        if kind == "move":
            await firmware.stage_move(core, 2)
            expect_no_lines(bench, [core], "MOVE")
            written = await firmware.issue(move_word())
        else:
            value = await firmware.stage_maint(kind, "core", core)
            written = await firmware.issue(value)
        # a pass creates at most one BI, so when the sweep snoops one line of a set the other lines of
        # that set are released, and their WriteBacks meet the revisits of the set
        groups = {}
        for address in lines:
            groups.setdefault((address & 1, line_set(address)), []).append(address)
        await bench.cycles(300)
        releases = [bench.release(core, address) for address in [a for a in lines if line_set(a) == 11][:4]]
        await bench.cycles(40)
        l1.snp_block = False
        await bench.cycles(60)
        l1.rsp_block = False
        l1.config.rsp_ready = 0.15
        schedule = []
        seen = len(bench.events)
        while not any(rise > written for rise in bench.irq_rises) and bench.cycle < written + 20000:
            await bench.cycles(1)
            for _, event, target, item in bench.events[seen:]:
                if event == "snp" and target == core:
                    for address in groups.get((item.line & 1, line_set(item.line)), []):
                        if address != item.line:
                            schedule.append((bench.cycle + rng.randint(0, 6), address))
            seen = len(bench.events)
            due = [entry for entry in schedule if entry[0] <= bench.cycle]
            schedule = [entry for entry in schedule if entry[0] > bench.cycle]
            for _, address in due:
                if l1.can_release(address):
                    releases.append(bench.release(core, address))
                elif l1.holds(address):
                    schedule.append((bench.cycle + 2, address))
        await firmware.wait_command(timeout=20000)
        l1.config.rsp_ready = 1.0
        await bench.wait_done(releases, 6000)
        crossed = [answer for cycle, event, target, answer in bench.events
                   if event == "srsp" and target == core and cycle >= written
                   and answer["kind"] == SRSP_RELEASE_PENDING]
        bench.log.info("%s of core %d: %d WriteBacks sent during the sweep, %d snoops answered release pending",
                       kind, core, len(releases), len(crossed))
        expect(len(releases) >= 20, f"only {len(releases)} WriteBacks could be sent during {kind}")
        expect(crossed, f"no sweep snoop of {kind} crossed a WriteBack, so the case was not reached")
        if kind == "clean":
            # clean leaves the copies in S and their dirty data in memory
            for address in lines:
                if l1.holds(address):
                    expect(l1.state(address) == "S", f"line {address:#x} in {l1.state(address)} after clean")
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(80000)
async def test_dr10_move_drain(dut):
    rng = random.Random(seed() + 10)
    pool = list(dict.fromkeys(make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 1 << 12))
                              for _ in range(8192)))
    # the moving core keeps its queues full of private lines while its MOVE runs
    pools = DomainPools(rng, pool, (0, 4), (MOVING,), private_lines=256)
    config = L1Config(p_request=1.0, p_unique=0.5, p_clean_unique=0.0, p_release=0.0, p_access=0.1,
                      lines=pool, capacity=96)
    bench, firmware = await start_with_firmware(dut, lines=pools.all_lines(), config=config)
    pools.place(bench, [ALL_CORES] + [0] * 7)
    await bench.cycles(INIT_WALK_CYCLES + 2500)
    await pools.prepare_move(bench, MOVING)
    await firmware.stage_move(MOVING, 4)
    expect_no_lines(bench, [MOVING], "MOVE of core 5")
    written = await firmware.issue(move_word())
    queued = [r for r in bench.l1[MOVING].requests.values() if r.accepted >= 0]
    done = await firmware.wait_command(move_word(), timeout=20000)
    pools.moved(bench, MOVING, firmware.shadow)
    drain = max((r.done for r in queued), default=written) - written
    late = [c for c in bench.req_accepts[MOVING] if written + 3 < c < bench.irq_rises[-1] - 3]
    bench.metric("move_drain_cycles", drain, "<=700")
    bench.metric("move_under_full_queues_cycles", done - written, "<=6000")
    expect(not late, f"core {MOVING}'s REQ accepted at cycles {late[:5]} while its MOVE ran")
    expect(all(r.done >= 0 for r in queued), "moving core's admitted requests not finished at CMD_DONE")
    expect(drain <= 700, f"moving core's {len(queued)} admitted requests took {drain} cycles to drain, more than "
                         "the 700 that round-robin arbitration without priority needs")
    await bench.finish(60000)
    pools.report(bench, "MOVE under full queues")


WINDOW_BASE = 0x1_2340_0000
WINDOW_LIMIT = WINDOW_BASE + 4 * 4096 - 1


@cocotb.test()
@top_test
@watchdog(80000)
async def test_dr6_window_queued_requests(dut):
    """Core requests into the window's new range are queued around the WINDOW command. The window must go live
    with no core holding a line of the range and memory holding its last written data."""
    window_lines = [(WINDOW_BASE >> 6) + index for index in range(256)]
    bench, firmware = await start_with_firmware(dut, lines=window_lines)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    for core in range(8):
        mine = window_lines[core * 16:(core + 1) * 16]
        await bench.wait_done([bench.request(core, REQ_READ_UNIQUE, a) for a in mine], 6000)
        for address in mine[::2]:
            bench.l1[core].write(address)
    await firmware.stage_window(2, WINDOW_BASE, WINDOW_LIMIT, 1)
    expect_no_lines(bench, list(range(16)), "WINDOW 2", set(window_lines))
    queued = []
    for core in range(8, 16):
        for address in window_lines[(core - 8) * 16 + 128:(core - 7) * 16 + 128][:12]:
            queued.append(bench.request(core, REQ_READ_SHARED, address))
    for core in range(8):
        for address in window_lines[core * 16 + 1:(core + 1) * 16:4]:
            queued.append(bench.request((core + 4) % 8, REQ_READ_SHARED, address))
    await bench.cycles(2)
    await firmware.issue(window_word(2))
    await firmware.wait_command(window_word(2))
    window = await firmware.active_window(2)
    expect(window == [WINDOW_BASE >> PAGE_SHIFT, WINDOW_LIMIT >> PAGE_SHIFT, 1], f"active window 2 {window}")
    await bench.cycles(200)
    # the WINDOW's BIs keep dirty data in the slice, so memory is compared after an LLC clean of the range
    if await firmware.has_llc():
        await firmware.llc_clean(base=WINDOW_BASE, limit=WINDOW_LIMIT, timeout=20000)
    stale = [a for a in window_lines if bench.mems[a & 1].read_line(a) != bench.model.golden(a)
             and not any(l1.state(a) == "M" for l1 in bench.l1)]
    expect(not stale, f"{len(stale)} lines of the window differ in memory from their last written value after "
                      f"the WINDOW, first {stale[0]:#x}" if stale else "")
    await bench.wait_done(queued, 8000)
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(60000)
async def test_dr14_one_window_of_two_staged(dut):
    first = 0x2_0000_0000
    second = 0x2_1000_0000
    bench, firmware = await start_with_firmware(dut)
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await firmware.stage_window(1, first, first + 0x1FFF, 1)
    await firmware.stage_window(2, second, second + 0x1FFF, 1)
    await firmware.command(window_word(1))
    active = [await firmware.active_window(w) for w in (1, 2)]
    expect(active[0] == [first >> 12, (first + 0x1FFF) >> 12, 1], f"commanded window 1 active as {active[0]}")
    expect(active[1] == [0, 0, 0], f"window 2 was staged only, yet it is active as {active[1]}")
    staged = [await firmware.read(RWZ_SHADOW_WIN_BASE + 32 + 4 * index) for index in range(3)]
    expect(staged == [second >> 12, (second + 0x1FFF) >> 12, 1], f"staged window 2 reads {staged}")

    # DMA reads: the commanded window serves, the staged one answers DECERR
    await firmware.clear_errors()
    bench.model.bypass_pages.append((first >> 12, (first + 0x1FFF) >> 12))
    dma = AxiMaster(AxiBus.from_prefix(dut, "byp"), dut.clk, dut.rst_n, reset_active_level=False)
    logging.getLogger(dma.read_if.log.name).setLevel(logging.WARNING)
    logging.getLogger(dma.write_if.log.name).setLevel(logging.WARNING)
    live = await dma.read(first + 0x40, 64)
    dead = await dma.read(second + 0x40, 64)
    expect(live.resp == AxiResp.OKAY, f"bypass read in the commanded window answered {live.resp}")
    expect(dead.resp == AxiResp.DECERR, f"bypass read in the staged-only window answered {dead.resp}, "
                                        "expected DECERR")
    counts = await firmware.counters()
    expect(counts[ERR_BYPASS_DECODE] == 1, f"bypass decode counter {counts[ERR_BYPASS_DECODE]}, expected 1")
    await bench.finish()
