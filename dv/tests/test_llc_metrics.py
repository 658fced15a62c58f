import random

import cocotb

from common import reads, top_test, watchdog
from env.channels import NUM_CORES, REQ_READ_SHARED, REQ_READ_UNIQUE, RSP_DATA_E, RSP_DATA_S, line_bank, make_line
from env.l1_model import L1Config
from test_llc_common import start_slice

HIT_LATENCY_TARGET = 12
HIT_RATE_TARGET = 0.6
PORT_RATE_TARGET = 0.45
MISS_LATENCY_TARGET = 5
WINDOW = 2000


def ar_between(bench, line, first, last):
    return [cycle for cycle in reads(bench, line, first) if cycle <= last]


async def warm(bench, lines, timeout=60000):
    """Reads every line once and gives each copy up at once, so the slice holds them all."""
    queues = [lines[core::NUM_CORES] for core in range(NUM_CORES)]
    positions = [0] * NUM_CORES
    for l1 in bench.l1:
        l1.config.capacity = 0

    def issue(cycle):
        for core, l1 in enumerate(bench.l1):
            queue = queues[core]
            while positions[core] < len(queue) and len(l1.requests) < 16 and l1.can_request(queue[positions[core]]):
                l1.request(REQ_READ_SHARED, queue[positions[core]], cycle)
                positions[core] += 1

    bench.cycle_hooks.append(issue)
    await bench.wait_until(lambda: all(positions[c] == len(queues[c]) for c in range(NUM_CORES)) and bench.idle()
                           and not any(l1.lines for l1 in bench.l1), timeout, "the warm-up reads")
    bench.cycle_hooks.remove(issue)


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_hit_latency(dut):
    lines = [make_line(bank, 0x3A0 + index, 0x10) for index in range(3) for bank in (0, 1)]
    bench, llc = await start_slice(dut, lines)
    for index, line in enumerate(lines):
        await llc.held_clean(index, line)
    await bench.cycles(100)
    worst = 0
    for step, line in enumerate(lines):
        record = await bench.acquire(8 + step, REQ_READ_UNIQUE if step % 2 else REQ_READ_SHARED, line)
        llc.no_read(record, "timed as a hit ")
        latency = record.first_beat - record.accepted
        bench.log.info("%s accepted %d first RSP beat %d", record, record.accepted, record.first_beat)
        worst = max(worst, latency)
        await bench.cycles(100)
    bench.metric("llc_hit_latency_cycles", worst, f"<={HIT_LATENCY_TARGET}")
    llc.expect(worst <= HIT_LATENCY_TARGET, f"LLC hit answered after {worst} cycles, target {HIT_LATENCY_TARGET}")
    await llc.finish()


@cocotb.test()
@top_test
@watchdog(400000)
async def test_llc_hit_throughput(dut):
    rng = random.Random(11)
    lines = [make_line(bank, set_index, tag) for set_index in range(1024) for bank in (0, 1) for tag in (1, 2, 3, 4)]
    rng.shuffle(lines)
    bench, llc = await start_slice(dut, lines)
    await warm(bench, lines)
    config = L1Config(p_request=1.0, p_unique=0.5, p_clean_unique=0.0, p_release=0.0, p_access=0.05,
                      lines=lines, capacity=128)
    for l1 in bench.l1:
        l1.config = L1Config(**{k: getattr(config, k) for k in config.__dataclass_fields__})
    await bench.cycles(1500)
    begin = bench.cycle
    await bench.cycles(WINDOW)
    end = bench.cycle
    served = [0, 0]
    total = [0, 0]
    for cycle, kind, core, record in bench.events:
        if kind == "rsp" and begin <= cycle < end and record.rsp_opcode in (RSP_DATA_E, RSP_DATA_S):
            total[line_bank(record.line)] += 1
            if not ar_between(bench, record.line, record.accepted, record.first_beat):
                served[line_bank(record.line)] += 1
    rates = [count / WINDOW for count in served]
    bench.log.info("data responses per bank %s, of which without an AR %s", total, served)
    for bank, rate in enumerate(rates):
        bench.metric(f"llc_hit_lines_per_cycle_bank{bank}", f"{rate:.3f}", f">={HIT_RATE_TARGET}")
    llc.expect(min(rates) >= HIT_RATE_TARGET, f"responses served without an AR per cycle {rates}, "
                                              f"target {HIT_RATE_TARGET}")
    await llc.finish(timeout=60000)


@cocotb.test()
@top_test
@watchdog(400000)
async def test_llc_memory_port_throughput(dut):
    rng = random.Random(13)
    lines = list(dict.fromkeys(make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 1 << 14))
                               for _ in range(131072)))
    capacity = 256
    config = L1Config(p_request=1.0, p_unique=0.5, p_clean_unique=0.0, p_release=0.0, p_access=0.05,
                      lines=lines, capacity=capacity)
    bench, llc = await start_slice(dut, lines, config)
    await bench.wait_until(lambda: all(len(l1.lines) >= capacity for l1 in bench.l1), 60000, "every L1 model to fill")
    await bench.cycles(1000)
    counts = [len(accepts) for accepts in bench.ar_accepts]
    await bench.cycles(WINDOW)
    rates = [(len(bench.ar_accepts[bank]) - counts[bank]) / WINDOW for bank in (0, 1)]
    for bank, rate in enumerate(rates):
        bench.metric(f"llc_memory_port_lines_per_cycle_bank{bank}", f"{rate:.3f}", f">={PORT_RATE_TARGET}")
    llc.expect(min(rates) >= PORT_RATE_TARGET, f"AR lines per cycle {rates}, target {PORT_RATE_TARGET}")
    await llc.finish(timeout=60000)


@cocotb.test()
@top_test
@watchdog(60000)
async def test_llc_read_miss_latency(dut):
    warm_lines = [make_line(bank, 0x3B0, 0x10) for bank in (0, 1)]
    probes = [make_line(bank, 0x3B4 + step, 0x10) for step in range(3) for bank in (0, 1)]
    bench, llc = await start_slice(dut, warm_lines + probes)
    await bench.wait_done([bench.request(0, REQ_READ_SHARED, line) for line in warm_lines], 8000)
    await bench.cycles(100)
    worst = 0
    for step, line in enumerate(probes):
        record = await bench.acquire(step + 1, REQ_READ_SHARED if step % 2 else REQ_READ_UNIQUE, line)
        found = ar_between(bench, line, record.accepted, record.done)
        llc.expect(found, f"{record} made no AR")
        worst = max(worst, (found[0] - record.accepted) if found else 1 << 20)
        await bench.cycles(120)
    bench.metric("llc_read_miss_latency_cycles", worst, f"<={MISS_LATENCY_TARGET}")
    llc.expect(worst <= MISS_LATENCY_TARGET, f"read miss AR after {worst} cycles, target {MISS_LATENCY_TARGET}")
    await llc.finish()
