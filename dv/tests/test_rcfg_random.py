import random

import cocotb

from common import expect, seed, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, make_line
from env.firmware import (
    ALL_CORES, ERR_DOMAIN, PAGE_SHIFT, RWZ_STATUS, STATUS_INIT,
)
from env.l1_model import L1Config
from rcfg_checks import DomainPools, ScopeWatch, expect_no_lines, lines_in, move_word, window_word
from test_random import address_pool

RANGE_A = 0x1_0000_0000
RANGE_B = 0x1_0001_0000
RESET_MASKS = [ALL_CORES] + [0] * 7


def range_lines(base, pages):
    return [(base >> 6) + index for index in range(64 * pages)]


def traffic(lines):
    return L1Config(p_request=0.25, p_unique=0.4, p_clean_unique=0.4, p_release=0.03, p_access=0.4,
                    snp_ready=0.7, rsp_ready=0.7, srsp_delay=(0, 6), lines=lines, capacity=48,
                    evict_e_with_data=0.5, beat_gap=0.3)


async def random_bench(dut, run_seed, extra=(), private=None):
    rng = random.Random(run_seed)
    lines = address_pool(rng, spread=256) + list(extra)
    private = private or {}
    every = lines + [address for pool in private.values() for address in pool]
    bench, firmware = await start_with_firmware(dut, lines=every, config=traffic(lines))
    for core, pool in private.items():
        bench.l1[core].config.lines = pool
    for bank, memory in enumerate(bench.mems):
        memory.backpressure(0.2, run_seed * 2 + bank)
    await bench.cycles(INIT_WALK_CYCLES + 600)
    return bench, firmware, rng, lines


async def pooled_bench(dut, run_seed, domains, movers, extra=()):
    rng = random.Random(run_seed)
    base = address_pool(rng, spread=256) + list(extra)
    pools = DomainPools(rng, base, domains, movers)
    bench, firmware = await start_with_firmware(dut, lines=pools.all_lines(), config=traffic(base))
    pools.place(bench, RESET_MASKS)
    for bank, memory in enumerate(bench.mems):
        memory.backpressure(0.2, run_seed * 2 + bank)
    await bench.cycles(INIT_WALK_CYCLES + 600)
    return bench, firmware, rng, base, pools


@cocotb.test()
@top_test
@watchdog(150000)
async def test_rcfg_random_move(dut):
    """MOVEs under random traffic with strict mode clear. The moving cores work on lines of their own, so no
    lookup may log a domain violation or snoop out of domain."""
    run_seed = 21 + 100 * (seed() - 1)
    rng = random.Random(run_seed)
    private = {core: [make_line(rng.randrange(2), rng.randrange(1024), 0x2000 + 64 * core + index)
                      for index in range(64)] for core in (5, 11)}
    bench, firmware, rng, lines = await random_bench(dut, run_seed, private=private)
    epoch = 0
    for core, to in ((5, 1), (11, 1), (5, 2), (11, 0), (5, 0)):
        await firmware.stage_move(core, to)
        expect_no_lines(bench, [core], f"MOVE of core {core} to domain {to}")
        await firmware.command(move_word(), timeout=20000)
        epoch += 1
        status = await firmware.read(RWZ_STATUS)
        expect(status >> 16 == epoch, f"epoch {status >> 16} after {epoch} MOVEs")
        await bench.cycles(rng.randint(200, 600))
    await bench.finish()
    counts = await firmware.counters()
    expect(counts[ERR_DOMAIN] == 0, f"{counts[ERR_DOMAIN]} domain violations logged with no line shared across "
                                    "domains")


@cocotb.test()
@top_test
@watchdog(150000)
async def test_rcfg_random_move_strict(dut):
    """MOVEs under random traffic on one shared pool with strict mode set, so lines are shared across domains
    and every out-of-domain holder is snooped and logged."""
    run_seed = 22 + 100 * (seed() - 1)
    bench, firmware, rng, lines = await random_bench(dut, run_seed)
    await firmware.mode(1)
    for core, to in ((5, 1), (9, 2), (5, 0), (9, 0)):
        await firmware.stage_move(core, to)
        expect_no_lines(bench, [core], f"MOVE of core {core} to domain {to}")
        await firmware.command(move_word(), timeout=20000)
        await bench.cycles(rng.randint(300, 700))
    await bench.finish()
    low, high = bench.model.violations
    counts = await firmware.counters()
    bench.log.info("domain violations logged %d, requests that snooped out of domain %d to %d, undecided by "
                   "reason %s", counts[ERR_DOMAIN], low, high, bench.model.violation_gap)
    expect(low <= counts[ERR_DOMAIN] <= high, f"{counts[ERR_DOMAIN]} domain violations logged, the model counts "
                                              f"{low} to {high} requests that snooped out of domain")
    await firmware.mode(0)


@cocotb.test()
@top_test
@watchdog(150000)
async def test_rcfg_random_window(dut):
    """WINDOWs over ranges that the random traffic uses. When one goes live with NC set no core holds a line of
    its range."""
    run_seed = 23 + 100 * (seed() - 1)
    window_lines = range_lines(RANGE_A, 4) + range_lines(RANGE_B, 2)
    bench, firmware, rng, lines = await random_bench(dut, run_seed, extra=window_lines)
    epoch = 0
    plan = ((0, RANGE_A, RANGE_A + 0x3FFF, 1), (1, RANGE_B, RANGE_B + 0x1FFF, 1),
            (0, RANGE_A, RANGE_A + 0x1FFF, 0), (1, RANGE_B + 0x1000, RANGE_B + 0x1FFF, 1))
    for w, base, limit, nc in plan:
        await firmware.stage_window(w, base, limit, nc)
        if nc:
            expect_no_lines(bench, list(range(16)), f"WINDOW {w}", set(lines_in(window_lines, base, limit)))
        await firmware.command(window_word(w), timeout=20000)
        epoch += 1
        window = await firmware.active_window(w)
        expect(window == [base >> PAGE_SHIFT, limit >> PAGE_SHIFT, nc], f"active window {w} is {window}")
        status = await firmware.read(RWZ_STATUS)
        expect(status >> 16 == epoch, f"epoch {status >> 16} after {epoch} WINDOWs")
        await bench.cycles(rng.randint(200, 600))
    await bench.finish()


@cocotb.test()
@top_test
@watchdog(200000)
async def test_rcfg_random_maint(dut):
    """MAINT clean and clean-invalidate by range, core and domain under random traffic. Every line in scope
    that a core held when the command was written is snooped or released before CMD_DONE."""
    run_seed = 24 + 100 * (seed() - 1)
    window_lines = range_lines(RANGE_A, 2)
    bench, firmware, rng, lines = await random_bench(dut, run_seed, extra=window_lines)
    await firmware.mode(1)
    await firmware.stage_move(6, 1)
    await firmware.command(move_word(), timeout=20000)
    await firmware.stage_move(7, 1)
    await firmware.command(move_word(), timeout=20000)
    in_range = set(lines_in(window_lines, RANGE_A, RANGE_A + 0x1FFF))
    plan = (("clean", "range", None, dict(lines=in_range, owned_only=True)),
            ("clean_inv", "range", None, dict(lines=in_range)),
            ("clean", "core", 3, dict(cores={3}, owned_only=True)),
            ("clean_inv", "core", 3, dict(cores={3})),
            ("clean", "domain", 1, dict(cores={6, 7}, owned_only=True)),
            ("clean_inv", "domain", 1, dict(cores={6, 7})))
    for op, scope, arg, watch_scope in plan:
        value = await firmware.stage_maint(op, scope, arg or 0, RANGE_A, RANGE_A + 0x1FFF)
        watch = ScopeWatch(bench, **watch_scope)
        await firmware.issue(value)
        await firmware.wait_command(value, timeout=20000)
        missed = watch.missed(bench.irq_rises[-1])
        bench.log.info("MAINT %s %s: %d pairs in scope", op, scope, len(watch.pairs))
        expect(not missed, f"MAINT {op} {scope}: {len(missed)} of {len(watch.pairs)} lines in scope neither "
                           f"snooped nor released before CMD_DONE, first core {missed[0][0] if missed else 0} "
                           f"line {missed[0][1] if missed else 0:#x}")
        await bench.cycles(rng.randint(100, 400))
    status = await firmware.read(RWZ_STATUS)
    expect(status >> 16 == 2, f"epoch {status >> 16} after two MOVEs and six MAINTs, expected 2")
    await bench.finish()
    await firmware.mode(0)


async def reset_mid_command(dut, kind, run_seed):
    window_lines = range_lines(RANGE_A, 4)
    pools = None
    if kind == "move":
        bench, firmware, rng, lines, pools = await pooled_bench(dut, run_seed, (0, 1), (5,), extra=window_lines)
    else:
        bench, firmware, rng, lines = await random_bench(dut, run_seed, extra=window_lines)
    for round_index in range(2):
        if kind == "move":
            await pools.prepare_move(bench, 5)
            await firmware.stage_move(5, 1)
            value = move_word()
        elif kind == "window":
            await firmware.stage_window(3, RANGE_A, RANGE_A + 0x3FFF, 1)
            value = window_word(3)
        else:
            value = await firmware.stage_maint("clean_inv", "domain", 0)
        await firmware.issue(value)
        await bench.cycles(rng.randint(20, 100) if round_index == 0 else 600)
        busy = (await firmware.read(RWZ_STATUS)) & 1
        bench.log.info("%s: reset %s", kind, "with the command running" if busy else "after the command ended")
        if round_index == 0:
            expect(busy, f"{kind} had finished before the reset in the middle of it")

        reader = {}

        def during():
            reader["task"] = cocotb.start_soon(firmware.access(False, RWZ_STATUS))

        if pools:
            pools.check(bench, f"before reset {round_index + 1}")
        await bench.reset(6, during=during)
        if pools:
            pools.place(bench, RESET_MASKS)
        first = [bench.request(0, REQ_READ_UNIQUE, lines[-1]), bench.request(1, REQ_READ_SHARED, lines[-2])]
        data, slverr = await reader["task"]
        expect(not slverr and data == STATUS_INIT, f"RWZ_STATUS {data:#x} (PSLVERR {slverr}) in the first cycles "
                                                   f"after a reset during {kind}, expected {STATUS_INIT:#x}")
        await bench.wait_done(first, 8000)
        expect(first[0].rsp_opcode == RSP_DATA_E, "first ReadUnique after reset not answered DataE")
        masks = await firmware.active_masks()
        expect(masks == [ALL_CORES] + [0] * 7, f"active masks {masks} after reset")
        expect(await firmware.shadow_masks() == masks, "shadow masks not at their reset values after reset")
        window = await firmware.active_window(3)
        expect(window == [0, 0, 0], f"active window 3 {window} after reset")
        status = await firmware.read(RWZ_STATUS)
        expect(status == 0, f"RWZ_STATUS {status:#x} after reset and the init walk, expected 0")

        # the same command runs to completion afterwards
        if kind == "move":
            await pools.prepare_move(bench, 5)
            await firmware.stage_move(5, 1)
            expect_no_lines(bench, [5], "MOVE after reset")
        elif kind == "window":
            await firmware.stage_window(3, RANGE_A, RANGE_A + 0x3FFF, 1)
        else:
            await firmware.stage_maint("clean_inv", "domain", 0)
        await firmware.command(value, timeout=20000)
        if kind == "move":
            pools.moved(bench, 5, firmware.shadow)
        await bench.cycles(400)
        if kind == "move":
            await pools.prepare_move(bench, 5)
            await firmware.stage_move(5, 0)
            await firmware.command(move_word(), timeout=20000)
            pools.moved(bench, 5, firmware.shadow)
    await bench.finish()
    if pools:
        pools.report(bench, f"reset during {kind}")


@cocotb.test()
@top_test
@watchdog(150000)
async def test_rcfg_reset_mid_move(dut):
    await reset_mid_command(dut, "move", 25 + 100 * (seed() - 1))


@cocotb.test()
@top_test
@watchdog(150000)
async def test_rcfg_reset_mid_window(dut):
    await reset_mid_command(dut, "window", 26 + 100 * (seed() - 1))


@cocotb.test()
@top_test
@watchdog(150000)
async def test_rcfg_reset_mid_maint(dut):
    await reset_mid_command(dut, "maint", 27 + 100 * (seed() - 1))
