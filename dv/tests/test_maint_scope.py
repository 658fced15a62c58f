import random

import cocotb

from common import expect, seed, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.channels import (REQ_READ_SHARED, REQ_READ_UNIQUE, SNP_INVALID, SNP_NAMES, SNP_SHARED, SETS_PER_BANK,
                          line_bank, line_set, make_line)
from env.firmware import OP_MOVE, RWZ_STATUS, command_word
from env.l1_model import L1Config
from test_seed_cases import fixed_seed

TAG = 0x2C0
OTHER_TAG = 0x2D0
MOVED_DOMAIN = 3
EMPTY_DOMAIN = 5
SWEEP_CYCLES = 2 * SETS_PER_BANK        # one set every two cycles per bank, both banks at once
# allowance for the command start and the snoops of the last BI
SWEEP_SLACK = 64
WARM_UP_CYCLES = 3000


def page_of(address):
    return address >> 6


def sent_between(bench, first, last):
    """(core, line, opcode) of every snoop sent from cycle first to cycle last."""
    return sorted((core, snp.line, snp.opcode) for cycle, kind, core, snp in bench.events
                  if kind == "snp" and first <= cycle <= last)


def describe(found):
    return ", ".join(f"{SNP_NAMES[opcode]} line {line:#x} to core {core}" for core, line, opcode in found) or "none"


async def run_maint(bench, firmware, op, scope, arg=0, base=None, limit=None, idle=True):
    """Runs one MAINT; returns the snoops sent meanwhile and the cycles from the command write to node_irq. On
    an idle node every snoop is the sweep's, so none may follow CMD_DONE."""
    value = await firmware.stage_maint(op, scope, arg, base, limit)
    rises = len(bench.irq_rises)
    written = await firmware.issue(value)
    await firmware.wait_command(value, timeout=20000)
    expect(len(bench.irq_rises) > rises, f"MAINT {op} {scope} did not raise node_irq")
    done = bench.irq_rises[rises]
    await bench.cycles(200)
    late = sent_between(bench, done + 1, bench.cycle)
    expect(not idle or not late, f"MAINT {op} {scope}: snoops after CMD_DONE: {describe(late)}")
    found = sent_between(bench, written, done)
    bench.log.info("MAINT %s %s: written at cycle %d, CMD_DONE %d cycles later, snoops %s", op, scope, written,
                   done - written, describe(found))
    return found, done - written


async def clean_slice(firmware, base, limit):
    """A filter MAINT leaves a line's dirty data in the slice when the line is held there, so memory is
    compared only after an LLC clean of the range. A node without the slice has written it already."""
    if await firmware.has_llc():
        await firmware.llc_clean(base=base, limit=limit, timeout=20000)


def expect_snoops(found, expected, what):
    expect(found == sorted(expected), f"{what}: snoops {describe(found)}, expected {describe(sorted(expected))}")


def expect_states(bench, expected, what):
    for core, address, state in expected:
        seen = bench.l1[core].state(address)
        expect(seen == state, f"{what}: core {core} holds line {address:#x} in {seen}, expected {state}")


@cocotb.test()
@top_test
@watchdog(120000)
async def test_maint_scope_at_ports(dut):
    """Each MAINT op and scope on an idle node snoops exactly the holders in scope with the specified snoop and
    leaves every other copy alone, and a full sweep takes at least one set every two cycles per bank."""
    in_range = [make_line(0, 0x40, TAG), make_line(1, 0x41, TAG), make_line(0, 0x42, TAG)]
    line_a, line_b, line_c = in_range
    below = make_line(1, 0x3F, TAG)            # last line of the page before the range
    above = make_line(0, 0x60, TAG)            # first line of the page after it
    shared_f = make_line(1, 0x50, OTHER_TAG)
    owned_g = make_line(0, 0x51, OTHER_TAG)
    owned_i = make_line(0, 0x52, OTHER_TAG)
    lines = in_range + [below, above, shared_f, owned_g, owned_i]
    expect(len({page_of(a) for a in in_range}) == 1 and page_of(below) + 1 == page_of(line_a) == page_of(above) - 1,
           "line placement does not give one page with a neighbour on each side")
    base = page_of(line_a) << 12
    limit = base + 0xFFF

    bench, firmware = await start_with_firmware(dut, lines=lines)
    await bench.cycles(INIT_WALK_CYCLES + 20)

    # cores 8 and 9 into domain 3
    await firmware.stage_move(8, MOVED_DOMAIN)
    await firmware.stage_move(9, MOVED_DOMAIN)
    await firmware.command(command_word(OP_MOVE), timeout=20000)
    epoch = (await firmware.read(RWZ_STATUS)) >> 16

    # holders
    await bench.acquire(1, REQ_READ_UNIQUE, line_a)
    bench.l1[1].write(line_a)
    await bench.acquire(2, REQ_READ_SHARED, line_b)
    await bench.acquire(3, REQ_READ_SHARED, line_b)
    await bench.acquire(4, REQ_READ_UNIQUE, line_c)
    await bench.acquire(1, REQ_READ_UNIQUE, above)
    bench.l1[1].write(above)
    await bench.acquire(5, REQ_READ_UNIQUE, below)
    bench.l1[5].write(below)
    expect_states(bench, [(1, line_a, "M"), (2, line_b, "S"), (3, line_b, "S"), (4, line_c, "E")], "setup")

    # clean by range: owned lines in the page only
    found, cycles = await run_maint(bench, firmware, "clean", "range", base=base, limit=limit)
    expect_snoops(found, [(1, line_a, SNP_SHARED), (4, line_c, SNP_SHARED)], "clean by range")
    expect(SWEEP_CYCLES <= cycles <= SWEEP_CYCLES + SWEEP_SLACK,
           f"clean by range ended {cycles} cycles after its write, an idle sweep passes one set every two cycles "
           f"per bank, so {SWEEP_CYCLES} to {SWEEP_CYCLES + SWEEP_SLACK} expected")
    expect_states(bench, [(1, line_a, "S"), (4, line_c, "S"), (2, line_b, "S"), (3, line_b, "S"),
                          (1, above, "M"), (5, below, "M")], "after clean by range")
    await clean_slice(firmware, base, limit)
    memory = bench.mems[0].read_line(line_a)
    expect(memory == bench.model.golden(line_a), f"memory of line {line_a:#x} misses the dirty data after clean")

    # clean-invalidate by core: the other sharer keeps its copy
    found, cycles = await run_maint(bench, firmware, "clean_inv", "core", 2)
    expect_snoops(found, [(2, line_b, SNP_INVALID)], "clean-invalidate of core 2")
    expect(cycles >= SWEEP_CYCLES, f"clean-invalidate of core 2 ended after {cycles} cycles")
    expect_states(bench, [(2, line_b, "I"), (3, line_b, "S"), (1, line_a, "S")], "after clean-invalidate of core 2")

    # clean-invalidate by domain: cores 8 and 9 only
    await bench.acquire(8, REQ_READ_SHARED, shared_f)
    await bench.acquire(9, REQ_READ_SHARED, shared_f)
    await bench.acquire(9, REQ_READ_UNIQUE, owned_g)
    bench.l1[9].write(owned_g)
    await bench.acquire(0, REQ_READ_UNIQUE, owned_i)
    bench.l1[0].write(owned_i)
    found, cycles = await run_maint(bench, firmware, "clean_inv", "domain", MOVED_DOMAIN)
    expect_snoops(found, [(8, shared_f, SNP_INVALID), (9, shared_f, SNP_INVALID), (9, owned_g, SNP_INVALID)],
                  f"clean-invalidate of domain {MOVED_DOMAIN}")
    expect(cycles >= SWEEP_CYCLES, f"clean-invalidate of domain {MOVED_DOMAIN} ended after {cycles} cycles")
    expect_states(bench, [(8, shared_f, "I"), (9, shared_f, "I"), (9, owned_g, "I"), (0, owned_i, "M")],
                  f"after clean-invalidate of domain {MOVED_DOMAIN}")
    await clean_slice(firmware, page_of(owned_g) << 12, (page_of(owned_g) << 12) + 0xFFF)
    memory = bench.mems[0].read_line(owned_g)
    expect(memory == bench.model.golden(owned_g), f"memory of line {owned_g:#x} misses the dirty data")

    # an empty domain has no sweep
    found, cycles = await run_maint(bench, firmware, "clean_inv", "domain", EMPTY_DOMAIN)
    expect_snoops(found, [], f"clean-invalidate of empty domain {EMPTY_DOMAIN}")
    expect(cycles < SWEEP_CYCLES, f"clean-invalidate of empty domain {EMPTY_DOMAIN} took {cycles} cycles, as long "
                                  "as a sweep")

    # clean-invalidate by range: every holder in the page
    await bench.acquire(6, REQ_READ_SHARED, line_a)
    found, cycles = await run_maint(bench, firmware, "clean_inv", "range", base=base, limit=limit)
    expect_snoops(found, [(1, line_a, SNP_INVALID), (6, line_a, SNP_INVALID), (3, line_b, SNP_INVALID),
                          (4, line_c, SNP_INVALID)], "clean-invalidate by range")
    expect(cycles >= SWEEP_CYCLES, f"clean-invalidate by range ended after {cycles} cycles")
    held = [(core, address) for core in range(16) for address in in_range if bench.l1[core].holds(address)]
    expect(not held, f"lines of the range still held after clean-invalidate: {held}")
    expect_states(bench, [(1, above, "M"), (5, below, "M"), (0, owned_i, "M")], "after clean-invalidate by range")

    after = (await firmware.read(RWZ_STATUS)) >> 16
    expect(after == epoch, f"epoch {after} after five MAINTs, expected {epoch} as after the MOVE")
    await bench.finish()


def traffic_pool(set_step, first_set):
    """Random lines of both banks on sets first_set, first_set + set_step and so on."""
    rng = random.Random(seed() + 500)
    return list(dict.fromkeys(make_line(rng.randrange(2),
                                        first_set + set_step * rng.randrange(SETS_PER_BANK // set_step),
                                        rng.randrange(1, 0x3000)) for _ in range(16384)))


def traffic_config(pool):
    return L1Config(p_request=0.0, p_unique=0.5, p_clean_unique=0.0, p_release=0.0, p_access=0.05,
                    lines=pool, capacity=128)


async def sweep_under_traffic(dut, name, set_step, first_set=0):
    """Cycles of a MAINT clean of core 0, which holds nothing, while cores 1 to 15 run random ReadShared and
    ReadUnique traffic on sets first_set, first_set + set_step and so on."""
    pool = traffic_pool(set_step, first_set)
    bench, firmware = await start_with_firmware(dut, lines=pool, config=traffic_config(pool))
    await bench.cycles(INIT_WALK_CYCLES + 20)
    for l1 in bench.l1[1:]:
        l1.config.p_request = 1.0
    await bench.cycles(WARM_UP_CYCLES)
    before = len(bench.events)
    found, cycles = await run_maint(bench, firmware, "clean", "core", 0, idle=False)
    accepted = sum(1 for event in bench.events[before:] if event[1] == "req")
    swept = [snoop for snoop in found if snoop[0] == 0]
    expect(not swept, f"{name}: a clean of core 0, which holds no line, sent snoops {describe(swept)}")
    bench.metric(f"{name}_sweep_cycles", cycles, f"<={SWEEP_CYCLES + SWEEP_SLACK}")
    walker = bench.dut.u_sweep.u_chk
    bench.log.info("%s: %d requests accepted during and after the sweep, walker passes %d, revisits %d, first pass "
                   "span %d cycles", name, accepted, int(walker.phase_passes_q.value),
                   int(walker.phase_revisits_q.value), int(walker.phase_walk_cycles_q.value))
    await bench.finish(60000)
    expect(cycles >= SWEEP_CYCLES, f"{name}: the sweep took {cycles} cycles, at least {SWEEP_CYCLES} expected")
    expect(cycles <= SWEEP_CYCLES + SWEEP_SLACK, f"{name}: the sweep took {cycles} cycles beside traffic, more than "
                                                 f"one set every two cycles per bank allows ({SWEEP_CYCLES} plus "
                                                 f"{SWEEP_SLACK})")


@cocotb.test()
@top_test
@watchdog(120000)
async def test_sweep_rate_random_traffic(dut):
    """The walker keeps one set every two cycles per bank beside random traffic on both sub-arrays."""
    await sweep_under_traffic(dut, "random_traffic", 1)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_sweep_rate_one_subarray(dut):
    """The walker keeps one set every two cycles per bank beside random traffic held on the even sub-array."""
    await sweep_under_traffic(dut, "even_subarray", 2)


@cocotb.test()
@top_test
@watchdog(120000)
async def test_sweep_rate_odd_subarray(dut):
    """The walker keeps one set every two cycles per bank beside random traffic held on the odd sub-array."""
    await sweep_under_traffic(dut, "odd_subarray", 2, 1)


@cocotb.test()
@top_test
@watchdog(120000)
@fixed_seed(5)
async def test_sweep_rate_random_traffic_seed5(dut):
    """Seed 5 of the random-traffic sweep, found by running seeds 1 to 6 of it."""
    await sweep_under_traffic(dut, "random_traffic_seed5", 1)


# LOSS OF REQUESTS
# While both cursors run, a sweep takes at most one traffic-lane slot in four on a sub-array. A clean of a core
# that holds nothing passes each set once, so the held sub-array of a bank gives up at most 512 slots to a sweep
# of at least 2,048 cycles. Every request and every release of the traffic needs a slot there, so the accepted
# requests keep at least three quarters of their rate without the sweep, whatever else limits them. The margin
# is for releases of lines filled before the first command, which keep their slots for about one fill latency
# while requests bear the whole loss, and for the spread of the two runs once they part. Three sweeps in a row
# keep that spread to about two percent.
LOSS_RATE_RATIO = 0.75
LOSS_MARGIN = 0.05
LOSS_SWEEPS = 3


async def traffic_from_reset(bench):
    """The same random traffic on cores 1 to 15 after every reset, warmed up."""
    for l1 in bench.l1:
        l1.random = random.Random(bench.seed * 7919 + l1.core)
        l1.config.p_request = 0.0
    await bench.cycles(INIT_WALK_CYCLES + 20)
    for l1 in bench.l1[1:]:
        l1.config.p_request = 1.0
    await bench.cycles(WARM_UP_CYCLES)


def accepted_per_bank(bench, windows, parity):
    """Requests accepted on sets of one parity, per bank, in the windows (first cycle, end cycle)."""
    counts = [0, 0]
    for cycle, kind, core, record in bench.events:
        if kind == "req" and line_set(record.line) % 2 == parity and any(a <= cycle < b for a, b in windows):
            counts[line_bank(record.line)] += 1
    return counts


async def sweep_loss(dut, name, parity):
    """Accepted-request rate of cores 1 to 15, with their traffic held on one sub-array of each bank, during
    back-to-back MAINT cleans of core 0 and over the same cycles of the same traffic from reset with no sweep."""
    pool = traffic_pool(2, parity)
    bench, firmware = await start_with_firmware(dut, lines=pool, config=traffic_config(pool))

    # traffic with the sweeps
    await traffic_from_reset(bench)
    warm_up = accepted_per_bank(bench, [(bench.cycle - WARM_UP_CYCLES, bench.cycle)], parity)
    windows = []
    for _ in range(LOSS_SWEEPS):
        value = await firmware.stage_maint("clean", "core", 0)
        rises = len(bench.irq_rises)
        written = await firmware.issue(value)
        await firmware.wait_command(value, timeout=20000)
        expect(len(bench.irq_rises) > rises, f"{name}: a MAINT did not raise node_irq")
        windows.append((written - bench.reset_release, bench.irq_rises[rises] - bench.reset_release))
    swept = accepted_per_bank(bench, [(bench.reset_release + a, bench.reset_release + b) for a, b in windows],
                              parity)
    await bench.cycles(200)

    # the same traffic from reset, no sweep
    await bench.reset(8)
    await traffic_from_reset(bench)
    repeat = accepted_per_bank(bench, [(bench.cycle - WARM_UP_CYCLES, bench.cycle)], parity)
    await bench.cycles(bench.reset_release + windows[-1][1] + 2 - bench.cycle)
    base = accepted_per_bank(bench, [(bench.reset_release + a, bench.reset_release + b) for a, b in windows],
                             parity)

    duration = sum(b - a for a, b in windows)
    floor = LOSS_RATE_RATIO - LOSS_MARGIN
    for number, (first, end) in enumerate(windows, 1):
        bench.metric(f"{name}_sweep{number}_cycles", end - first, " none")
    ratios = []
    for bank in (0, 1):
        ratio = swept[bank] / base[bank] if base[bank] else 0.0
        ratios.append(ratio)
        bench.metric(f"{name}_requests_per_cycle_bank{bank}", f"{swept[bank] / duration:.3f}", " none")
        bench.metric(f"{name}_baseline_requests_per_cycle_bank{bank}", f"{base[bank] / duration:.3f}", " none")
        bench.metric(f"{name}_rate_ratio_bank{bank}", f"{ratio:.3f}", f">={floor:.2f}")
    bench.log.info("%s: warm-up requests per bank %s with the sweeps and %s without, over %d cycles", name, warm_up,
                   repeat, WARM_UP_CYCLES)
    await bench.finish(60000)
    expect(warm_up == repeat, f"{name}: the two runs accepted {warm_up} and {repeat} requests per bank in their "
                              "warm-up, so the traffic was not the same")
    for bank in (0, 1):
        expect(ratios[bank] >= floor,
               f"{name}: bank {bank} accepted {swept[bank]} requests in the {duration} cycles of {LOSS_SWEEPS} "
               f"sweeps and {base[bank]} without them, a ratio of {ratios[bank]:.3f}. Losing at most one slot in "
               f"four allows {LOSS_RATE_RATIO}, less a margin of {LOSS_MARGIN}")


@cocotb.test()
@top_test
@watchdog(200000)
async def test_sweep_loss_one_subarray(dut):
    """With traffic held on the even sub-array, a sweep costs the accepted requests at most a quarter of their
    rate."""
    await sweep_loss(dut, "even_subarray_loss", 0)


@cocotb.test()
@top_test
@watchdog(200000)
async def test_sweep_loss_odd_subarray(dut):
    """With traffic held on the odd sub-array, a sweep costs the accepted requests at most a quarter of their
    rate."""
    await sweep_loss(dut, "odd_subarray_loss", 1)
