import random
from collections import Counter

import cocotb

from common import expect, seed, start_with_firmware, top_test, watchdog
from env.bench import INIT_WALK_CYCLES
from env.bypass import unpause
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, line_bank, line_set, make_line
from env.firmware import IRQ_CMD_DONE, IRQ_COMMAND_REFUSED, RWZ_IRQ_STATUS
from env.l1_model import L1Config
from rcfg_checks import expect_no_lines, move_word

MOVE_CYCLES_TARGET = 6000
RATE_RATIO_TARGET = 0.85
MOVING = 0
MOVING_LINES = 1024
WARM_UP = 3000
BASELINE_WINDOW = 8000


async def fill_moving_core(bench):
    """The moving core reads 1,024 lines, 16 at a time, and dirties half of them in each bank."""
    lines = [make_line(index & 1, index >> 1, 0x3000) for index in range(MOVING_LINES)]
    l1 = bench.l1[MOVING]
    pending = []
    for index, address in enumerate(lines):
        while len(l1.requests) >= 16:
            await bench.cycles(1)
        dirty = (index >> 1) % 2 == 0
        pending.append(bench.request(MOVING, REQ_READ_UNIQUE if dirty else REQ_READ_SHARED, address))
    await bench.wait_done(pending, 20000)
    for index, address in enumerate(lines):
        if (index >> 1) % 2 == 0:
            l1.write(address)
    expect(len(l1.lines) == MOVING_LINES, f"moving core holds {len(l1.lines)} lines after the fill")
    return lines


async def move_filled_core(bench, firmware, offset=None):
    """Stages and writes the MOVE of the filled core, and returns the cycles of the command write and of
    its interrupt. With an offset, the staging must end that many cycles after reset."""
    await firmware.stage_move(MOVING, 1)
    if offset is not None:
        reached = bench.cycle - bench.reset_release
        expect(reached == offset, f"second run reached the MOVE command at offset {reached}, the run without "
                                  f"it at {offset}")
    expect_no_lines(bench, [MOVING], "MOVE of the filled core")
    written = await firmware.issue(move_word())
    await firmware.wait_command(move_word(), timeout=30000)
    return written, bench.irq_rises[-1]


def accepted(bench, begin, end):
    return sum(1 for core in range(16) if core != MOVING
               for cycle in bench.req_accepts[core] if begin <= cycle < end)


def w_lines(bench, begin, end):
    return [sum(1 for cycle in beats if begin <= cycle < end) / 2 for beats in bench.w_beats]


def phase_counters(bench):
    """Step counters of the last command and sweep, kept by the bound checkers of the
    reconfiguration engine, the sweep walker and the trackers."""
    engine = bench.dut.u_rcfg.u_chk
    walker = bench.dut.u_sweep.u_chk
    names = {"drain": engine.phase_drain_cycles_q, "sweep": engine.phase_sweep_cycles_q,
             "settle": engine.phase_settle_cycles_q,
             "walker": walker.phase_sweep_cycles_q, "walk": walker.phase_walk_cycles_q,
             "passes": walker.phase_passes_q, "revisits": walker.phase_revisits_q}
    for bank in (0, 1):
        tracker = bench.dut[f"g_bank[{bank}]"].u_bank.u_trk.u_chk
        names[f"full{bank}"] = tracker.phase_sweep_bi_full_cycles_q
        names[f"kept_wait{bank}"] = tracker.phase_kept_wait_cycles_q
    return {name: int(handle.value) for name, handle in names.items()}


async def run_phase(bench, traffic_lines):
    """Fills the moving core, then starts ReadShared/ReadUnique traffic on the other 15 cores."""
    for l1 in bench.l1:
        l1.random = random.Random(bench.seed * 7919 + l1.core)
        l1.config.p_request = 0.0
    bench.l1[MOVING].config.lines = []
    bench.l1[MOVING].config.capacity = MOVING_LINES
    await bench.cycles(INIT_WALK_CYCLES + 20)
    lines = await fill_moving_core(bench)
    for l1 in bench.l1:
        if l1.core != MOVING:
            l1.config.p_request = 1.0
            l1.config.lines = traffic_lines
    await bench.cycles(WARM_UP)
    return lines


@cocotb.test()
@top_test
@watchdog(200000)
async def test_rcfg_move_target(dut):
    """MOVE of a core with 1,024 tracked lines, half dirty, while the other 15 cores run random
    ReadShared/ReadUnique traffic. The same run without the MOVE, from the same seed, gives the baseline."""
    rng = random.Random(seed() + 1000)
    traffic_lines = list(dict.fromkeys(make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 0x3000))
                                       for _ in range(16384)))
    config = L1Config(p_request=0.0, p_unique=0.5, p_clean_unique=0.0, p_release=0.0, p_access=0.05,
                      capacity=128)
    bench, firmware = await start_with_firmware(dut, lines=traffic_lines, config=config)

    # baseline: the same traffic with no MOVE
    await run_phase(bench, traffic_lines)
    base_begin = bench.cycle - bench.reset_release
    base_start = bench.cycle
    await bench.cycles(BASELINE_WINDOW)

    # the same run again from reset, with the MOVE written at the same cycle
    await bench.reset(8)
    await run_phase(bench, traffic_lines)
    offset = bench.cycle - bench.reset_release
    expect(offset == base_begin, f"second run reached the MOVE at offset {offset}, baseline at {base_begin}")
    written, done = await move_filled_core(bench, firmware)
    duration = done - written
    shift = written - bench.reset_release - base_begin
    moved = accepted(bench, written, done) / duration
    base = accepted(bench, base_start + shift, base_start + shift + duration) / duration
    ratio = moved / base if base else 0.0
    swept = [cycle for cycle, kind, core, snp in bench.events
             if kind == "snp" and core == MOVING and written <= cycle <= done]
    w_move = w_lines(bench, written, done)
    w_base = w_lines(bench, base_start + shift, base_start + shift + duration)
    bench.metric("move_cycles", duration, f"<={MOVE_CYCLES_TARGET}")
    bench.metric("move_other_cores_rate_ratio", f"{ratio:.3f}", f">={RATE_RATIO_TARGET}")
    bench.metric("move_other_cores_requests_per_cycle", f"{moved:.3f}", " none")
    bench.metric("baseline_other_cores_requests_per_cycle", f"{base:.3f}", " none")
    bench.metric("move_first_sweep_snoop_cycles", (swept[0] - written) if swept else -1, " none")
    bench.metric("move_sweep_snoops_to_moving_core", len(swept), " none")
    phases = phase_counters(bench)
    bench.metric("move_phase_drain_cycles", phases["drain"], " none")
    bench.metric("move_phase_sweep_cycles", phases["sweep"], " none")
    bench.metric("move_phase_settle_cycles", phases["settle"], " none")
    bench.metric("move_phase_other_cycles", duration - phases["drain"] - phases["sweep"] - phases["settle"],
                 " none")
    bench.metric("move_sweep_first_passes", phases["passes"] - phases["revisits"], " none")
    bench.metric("move_sweep_revisit_passes", phases["revisits"], " none")
    bench.metric("move_sweep_first_pass_span_cycles", phases["walk"], " none")
    bench.metric("move_sweep_tail_cycles", phases["walker"] - phases["walk"], " none")
    for bank in (0, 1):
        bench.metric(f"move_sweep_bi_full_cycles_bank{bank}", phases[f"full{bank}"], " none")
        bench.metric(f"move_sweep_kept_wait_cycles_bank{bank}", phases[f"kept_wait{bank}"], " none")
    for bank in (0, 1):
        bench.metric(f"move_w_lines_per_cycle_bank{bank}", f"{w_move[bank] / duration:.3f}", " none")
        bench.metric(f"baseline_w_lines_per_cycle_bank{bank}", f"{w_base[bank] / duration:.3f}", " none")
    expect(base_start + shift + duration <= base_start + BASELINE_WINDOW,
           f"MOVE took {duration} cycles, longer than the {BASELINE_WINDOW}-cycle baseline window")
    await bench.finish(60000)
    expect(duration <= MOVE_CYCLES_TARGET, f"MOVE took {duration} cycles, target {MOVE_CYCLES_TARGET}")
    expect(ratio >= RATE_RATIO_TARGET, f"other cores accepted {moved:.3f} requests per cycle during the MOVE, "
                                       f"{ratio:.3f} of the {base:.3f} without it, target {RATE_RATIO_TARGET}")


MIXED_FOOTPRINT = 16384
MIXED_WARM_UP = 2000
MIXED_WINDOW = 4000
MIXED_MIX = (4, 3, 2)
RATE_BIN = 500
RATE_BINS_AFTER = 4
# the MOVE's target, the bins after it and one bin of slack
REFERENCE_CYCLES = MOVE_CYCLES_TARGET + (RATE_BINS_AFTER + 1) * RATE_BIN
ONE_SUBARRAY_MOVING_BASE = 0x3_0000_0000
ONE_SUBARRAY_FOOTPRINT_BASE = 0x4_0000_0000


async def fill_moving_core_unique(bench, lines):
    """The moving core takes its lines by ReadUnique, 16 at a time, and stores to every other one."""
    l1 = bench.l1[MOVING]
    pending = []
    for address in lines:
        while len(l1.requests) >= 16:
            await bench.cycles(1)
        pending.append(bench.request(MOVING, REQ_READ_UNIQUE, address))
    await bench.wait_done(pending, 20000)
    for index, address in enumerate(lines):
        if index % 2 == 0:
            l1.write(address)
    expect(len(l1.lines) == len(lines), f"moving core holds {len(l1.lines)} lines after the fill")


def mixed_config():
    return L1Config(p_request=0.0, mix=MIXED_MIX, p_release=0.0, p_store=0.0, capacity=64,
                    snp_ready=0.9, rsp_ready=0.9)


def seed_memories(bench):
    """Memory answers in 4 to 30 cycles with AR, AW and W ready 80% of the time, drawn from the test's seed."""
    for bank, memory in enumerate(bench.mems):
        memory.random_latency(4, 30, seed() * 2 + bank, in_order=False)
        memory.backpressure(0.2, seed() * 2 + bank, readies_only=True)


async def start_mixed(dut, traffic_lines):
    bench, firmware = await start_with_firmware(dut, lines=traffic_lines, config=mixed_config())
    seed_memories(bench)
    return bench, firmware


async def restart_mixed(bench):
    """Resets the node, the cores and memory, and leaves the L1 configurations and the memory generators as
    start_mixed did, so that the next run repeats the last one cycle for cycle."""
    await bench.reset(8)
    for l1 in bench.l1:
        l1.config = mixed_config()
    seed_memories(bench)


async def fill_under_mixed_traffic(bench, moving_lines, traffic_lines):
    """Fills the moving core, then starts the mixed traffic on the other 15 cores and warms it up."""
    for l1 in bench.l1:
        l1.random = random.Random(bench.seed * 7919 + l1.core)
    moving = bench.l1[MOVING]
    moving.config.capacity = MOVING_LINES
    moving.config.lines = []
    await bench.cycles(INIT_WALK_CYCLES + 20)
    await fill_moving_core_unique(bench, moving_lines)
    for l1 in bench.l1:
        if l1.core != MOVING:
            l1.config.p_request = 0.5
            l1.config.p_release = 0.03
            l1.config.p_store = 0.1
            l1.config.lines = traffic_lines
    await bench.cycles(MIXED_WARM_UP)


def rate_bins(requests, begin, end):
    """Requests per cycle in all and per bank over bins of RATE_BIN cycles from begin, the last one cut at end."""
    bins = []
    for first in range(begin, end, RATE_BIN):
        last = min(first + RATE_BIN, end)
        counts = [0, 0]
        for cycle, bank in requests:
            if first <= cycle < last:
                counts[bank] += 1
        bins.append((sum(counts) / (last - first), counts[0] / (last - first), counts[1] / (last - first)))
    return bins


def requests_between(bench, begin, end, origin):
    """Counts of (cycle from origin, core, opcode, line) of every REQ transfer in [begin, end)."""
    return Counter((cycle - origin, core, record.opcode, record.line) for cycle, kind, core, record in bench.events
                   if kind == "req" and begin <= cycle < end)


def report_bank_rates(bench, prefix, spans):
    """The other cores' accepted rate per bank over each span, and in bins of RATE_BIN cycles."""
    requests = [(cycle, line_bank(record.line)) for cycle, kind, core, record in bench.events
                if kind == "req" and core != MOVING]
    for phase, (begin, end) in spans.items():
        for bank in (0, 1):
            count = sum(1 for cycle, other in requests if other == bank and begin <= cycle < end)
            bench.metric(f"{prefix}_{phase}_requests_per_cycle_bank{bank}", f"{count / (end - begin):.3f}", " none")
    for phase, (begin, end) in spans.items():
        for index, (total, bank0, bank1) in enumerate(rate_bins(requests, begin, end)):
            name = f"{prefix}_{phase}_bin{index:02d}"
            bench.metric(f"{name}_requests_per_cycle", f"{total:.3f}", " none")
            bench.metric(f"{name}_requests_per_cycle_bank0", f"{bank0:.3f}", " none")
            bench.metric(f"{name}_requests_per_cycle_bank1", f"{bank1:.3f}", " none")


async def measure_mixed_move(bench, firmware, prefix, moving_lines, traffic_lines, bins=False):
    """Runs the mixed traffic twice from reset, first without the MOVE but with its shadow masks staged, then
    with the MOVE written at the same offset. The rate during the MOVE is compared with the MIXED_WINDOW cycles
    before the command and with the same cycles of the first run, whose REQ transfers must match the second
    run's from the baseline window to the command. With bins, the rate of both runs is also reported per bank
    in bins before, during and after the MOVE."""

    # traffic without the MOVE
    await fill_under_mixed_traffic(bench, moving_lines, traffic_lines)
    first_reset = bench.reset_release
    await bench.cycles(MIXED_WINDOW)
    await firmware.stage_move(MOVING, 1)
    staged = bench.cycle - first_reset

    # the status write that issue() makes ahead of the command keeps APB the same up to the command
    await firmware.write(RWZ_IRQ_STATUS, IRQ_CMD_DONE | IRQ_COMMAND_REFUSED)
    await bench.cycles(REFERENCE_CYCLES)
    first_end = bench.cycle

    # the same traffic again from reset
    await restart_mixed(bench)
    shift = bench.reset_release - first_reset
    await fill_under_mixed_traffic(bench, moving_lines, traffic_lines)
    base_start = bench.cycle
    await bench.cycles(MIXED_WINDOW)
    base = accepted(bench, base_start, base_start + MIXED_WINDOW) / MIXED_WINDOW

    # MOVE of the filled core under the same traffic
    written, done = await move_filled_core(bench, firmware, offset=staged)
    duration = done - written
    moved = accepted(bench, written, done) / duration
    ratio = moved / base if base else 0.0
    phases = phase_counters(bench)
    bench.metric(f"{prefix}_move_cycles", duration, f"<={MOVE_CYCLES_TARGET}")
    bench.metric(f"{prefix}_move_other_cores_rate_ratio", f"{ratio:.3f}", f">={RATE_RATIO_TARGET}")
    bench.metric(f"{prefix}_move_other_cores_requests_per_cycle", f"{moved:.3f}", " none")
    bench.metric(f"{prefix}_baseline_other_cores_requests_per_cycle", f"{base:.3f}", " none")

    # the same cycles of the run without the MOVE
    repeated = requests_between(bench, base_start, written, bench.reset_release)
    reference = requests_between(bench, base_start - shift, written - shift, first_reset)
    differing = sorted(((repeated - reference) + (reference - repeated)).elements())
    no_move_end = min(done - shift, first_end)
    no_move = accepted(bench, written - shift, no_move_end) / max(1, no_move_end - written + shift)
    same_ratio = moved / no_move if no_move else 0.0
    bench.metric(f"{prefix}_requests_differing_before_command", len(differing), "=0")
    bench.metric(f"{prefix}_no_move_other_cores_requests_per_cycle", f"{no_move:.3f}", " none")
    bench.metric(f"{prefix}_move_other_cores_rate_ratio_same_window", f"{same_ratio:.3f}", f">={RATE_RATIO_TARGET}")

    for name in ("drain", "sweep", "settle"):
        bench.metric(f"{prefix}_move_phase_{name}_cycles", phases[name], " none")
    bench.metric(f"{prefix}_move_sweep_first_passes", phases["passes"] - phases["revisits"], " none")
    bench.metric(f"{prefix}_move_sweep_revisit_passes", phases["revisits"], " none")
    for bank in (0, 1):
        bench.metric(f"{prefix}_move_sweep_bi_full_cycles_bank{bank}", phases[f"full{bank}"], " none")
        bench.metric(f"{prefix}_move_sweep_kept_wait_cycles_bank{bank}", phases[f"kept_wait{bank}"], " none")

    # rate per bank around the MOVE, in both runs
    covered = done - shift
    if bins:
        after = done + RATE_BINS_AFTER * RATE_BIN
        await bench.cycles(max(0, after - bench.cycle))
        spans = {"baseline": (base_start, base_start + MIXED_WINDOW), "move": (written, done), "after": (done, after)}
        report_bank_rates(bench, prefix, spans)
        report_bank_rates(bench, f"{prefix}_no_move", {phase: (begin - shift, min(end - shift, first_end))
                                                       for phase, (begin, end) in spans.items()
                                                       if begin - shift < first_end})
        covered = after - shift

    for memory in bench.mems:
        for channel in memory.channels():
            unpause(channel)
    await bench.finish(60000)
    shown = ", ".join(f"offset {offset} core {core} opcode {opcode} line {line:#x}"
                      for offset, core, opcode, line in differing[:4])
    expect(not differing, f"{len(differing)} REQ transfers differ between the runs with and without the MOVE "
                          f"before the command, first {shown}")
    expect(covered <= first_end, f"the run without the MOVE ends {covered - first_end} cycles before the end of "
                                 "the span that it is compared over")
    expect(duration <= MOVE_CYCLES_TARGET, f"MOVE took {duration} cycles, target {MOVE_CYCLES_TARGET}")
    expect(ratio >= RATE_RATIO_TARGET, f"other cores accepted {moved:.3f} requests per cycle during the MOVE, "
                                       f"{ratio:.3f} of the {base:.3f} before it, target {RATE_RATIO_TARGET}")
    expect(same_ratio >= RATE_RATIO_TARGET, f"other cores accepted {moved:.3f} requests per cycle during the MOVE, "
                                            f"{same_ratio:.3f} of the {no_move:.3f} in the same cycles without it, "
                                            f"target {RATE_RATIO_TARGET}")


@cocotb.test()
@top_test
@watchdog(200000)
async def test_rcfg_move_target_mixed(dut):
    """MOVE of a core with 1,024 tracked lines, half dirty, while the other 15 cores offer a request with
    probability 0.5 per cycle: ReadShared, ReadUnique and CleanUnique in the ratio 4:3:2, stores, releases
    over 64 lines and at random. Every core, the moving one included, takes snoops and responses in 90% of
    cycles. Memory answers each read in its own 4 to 30 cycles, out of order across IDs, with AR, AW and W
    ready 80% of the time. The rate during the MOVE is compared with the 4,000 cycles before the command, and
    with the same cycles of a first run from reset of the same traffic without the MOVE, which must accept the
    same requests as the second up to the command."""
    rng = random.Random(seed() + 2000)
    traffic_lines = set()
    while len(traffic_lines) < MIXED_FOOTPRINT:
        traffic_lines.add(make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 0x3000)))
    traffic_lines = sorted(traffic_lines)
    moving_lines = [make_line(index & 1, index >> 1, 0x3000) for index in range(MOVING_LINES)]
    bench, firmware = await start_mixed(dut, traffic_lines)
    await measure_mixed_move(bench, firmware, "mixed", moving_lines, traffic_lines)


@cocotb.test()
@top_test
@watchdog(200000)
async def test_rcfg_move_target_mixed_one_subarray(dut):
    """The mixed MOVE with the moving core's lines in one sub-array of each bank, the even sets of bank 0 and
    the odd sets of bank 1 (PA[7] equal to PA[6]), and traffic on 16,384 consecutive lines, 8 in every set.
    The rate is reported per bank in 500-cycle bins over the baseline, the MOVE and 2,000 cycles after it, for
    the run with the MOVE and for the same cycles of the run without it."""
    moving_lines = [(ONE_SUBARRAY_MOVING_BASE >> 6) + 2 * index + index % 2 for index in range(MOVING_LINES)]
    traffic_lines = [(ONE_SUBARRAY_FOOTPRINT_BASE >> 6) + index for index in range(MIXED_FOOTPRINT)]
    expect(all(line_set(line) % 2 == line_bank(line) for line in moving_lines)
           and sorted(line_set(line) for line in moving_lines) == list(range(MOVING_LINES)),
           "moving lines do not fill the even sets of bank 0 and the odd sets of bank 1")
    bench, firmware = await start_mixed(dut, traffic_lines)
    await measure_mixed_move(bench, firmware, "one_subarray", moving_lines, traffic_lines, bins=True)
