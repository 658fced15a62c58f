import random

import cocotb

from common import allocation_off, expect, start, top_test
from env.channels import REQ_READ_SHARED, REQ_READ_UNIQUE, make_line
from env.l1_model import L1Config

LATENCY_TARGET = 5
THROUGHPUT_TARGET = 0.45


@cocotb.test()
@top_test
async def test_read_miss_latency(dut):
    warm = [make_line(bank, 0x7, 0x7) for bank in (0, 1)]
    probes = [make_line(bank, 0x9 + step, 0x9) for step in range(3) for bank in (0, 1)]
    bench = await start(dut, lines=warm + probes)
    await bench.wait_done([bench.request(0, REQ_READ_SHARED, address) for address in warm], 8000)
    await bench.cycles(100)
    worst = 0
    for step, address in enumerate(probes):
        record = bench.request(step + 1, REQ_READ_SHARED if step % 2 else REQ_READ_UNIQUE, address)
        await bench.wait_done([record])
        starts = [cycle for cycle, bank, line in bench.ar_starts if line == address and cycle >= record.accepted]
        expect(starts, f"no AR for {record}")
        latency = starts[0] - record.accepted
        bench.log.info("%s accepted %d AR valid %d", record, record.accepted, starts[0])
        worst = max(worst, latency)
        await bench.cycles(120)
    bench.metric("read_miss_latency_cycles", worst, f"<={LATENCY_TARGET}")
    await bench.finish()
    expect(worst <= LATENCY_TARGET, f"read miss AR after {worst} cycles, target {LATENCY_TARGET}")


async def throughput(dut, p_unique, window=2000, capacity=1024, pool=65536, name="throughput"):
    rng = random.Random(7)
    lines = list(dict.fromkeys(make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 1 << 14))
                               for _ in range(pool)))
    config = L1Config(p_request=1.0, p_unique=p_unique, p_clean_unique=0.0, p_release=0.0, p_access=0.05,
                      lines=lines, capacity=capacity)
    bench = await start(dut, lines=lines, config=config)
    # Slice hits never reach the memory port, so the port's own figure is taken with allocation off.
    # test_llc_memory_port_throughput takes it with the slice allocating on a footprint far larger.
    await allocation_off(bench)
    await bench.wait_until(lambda: all(len(l1.lines) >= capacity for l1 in bench.l1), 60000,
                           "every L1 model to fill")
    begin = bench.cycle
    counts = [len(accepts) for accepts in bench.ar_accepts]
    occupancy = [0, 0]

    def sample(cycle):
        for l1 in bench.l1:
            for record in l1.requests.values():
                if record.accepted >= 0:
                    occupancy[record.line & 1] += 1

    bench.cycle_hooks.append(sample)
    accepted_before = sum(1 for event in bench.events if event[1] == "req")
    await bench.cycles(window)
    bench.cycle_hooks.remove(sample)
    accepted = sum(1 for event in bench.events if event[1] == "req") - accepted_before
    bench.log.info("window: %d requests accepted, mean accepted and unanswered per bank %s", accepted,
                   [round(value / window, 1) for value in occupancy])
    rates = [(len(bench.ar_accepts[bank]) - counts[bank]) / window for bank in (0, 1)]
    for bank, rate in enumerate(rates):
        bench.metric(f"{name}_lines_per_cycle_bank{bank}", f"{rate:.3f}", f">={THROUGHPUT_TARGET}")
    bench.log.info("window %d..%d, L1 capacity %d lines", begin, bench.cycle, capacity)
    ar_by_line = {}
    for cycle, bank, address in bench.ar_starts:
        ar_by_line.setdefault(address, []).append(cycle)
    split = {"accept_to_ar": [], "ar_to_first_beat": [], "r_last_to_first_beat": [], "accept_to_done": []}
    for cycle, kind, core, record in bench.events:
        if kind == "rsp" and begin <= record.accepted and record.done <= bench.cycle:
            starts = [c for c in ar_by_line.get(record.line, []) if record.accepted <= c <= record.first_beat]
            split["accept_to_done"].append(record.done - record.accepted)
            if starts:
                split["accept_to_ar"].append(starts[0] - record.accepted)
                split["ar_to_first_beat"].append(record.first_beat - starts[0])
                if record.line in bench.r_last and bench.r_last[record.line] <= record.first_beat:
                    split["r_last_to_first_beat"].append(record.first_beat - bench.r_last[record.line])
    for key, values in split.items():
        values.sort()
        if values:
            bench.log.info("%s cycles: median %d, 90th %d, max %d over %d requests", key, values[len(values) // 2],
                           values[len(values) * 9 // 10], values[-1], len(values))
    await bench.finish(60000)
    latency = await unloaded_latency(bench, name)
    expect(min(rates) >= THROUGHPUT_TARGET and latency <= LATENCY_TARGET,
           f"AR rate per bank {rates}, target {THROUGHPUT_TARGET}; unloaded read miss AR after {latency} cycles, "
           f"target {LATENCY_TARGET}")


async def unloaded_latency(bench, name):
    """Single misses on the drained node, to lines outside the traffic's pool."""
    worst = 0
    for step in range(6):
        address = make_line(step & 1, 0x3C0 + step, 1 << 14)
        record = bench.request(step + 1, REQ_READ_SHARED if step % 2 else REQ_READ_UNIQUE, address)
        await bench.wait_done([record])
        starts = [cycle for cycle, bank, line in bench.ar_starts if line == address and cycle >= record.accepted]
        expect(starts, f"no AR for {record}")
        worst = max(worst, starts[0] - record.accepted)
        await bench.cycles(120)
    bench.metric(f"{name}_read_miss_latency_cycles", worst, f"<={LATENCY_TARGET}")
    await bench.drain()
    return worst


@cocotb.test()
@top_test
async def test_throughput(dut):
    await throughput(dut, p_unique=0.5)


@cocotb.test()
@top_test
async def test_dr9_throughput_with_snoops(dut):
    """Lines are drawn from a small pool so that requests find other holders and snoop them."""
    rng = random.Random(9)
    lines = list(dict.fromkeys(make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 1 << 14))
                               for _ in range(1024)))
    config = L1Config(p_request=1.0, p_unique=0.5, p_clean_unique=0.3, p_release=0.0, p_access=0.2,
                      lines=lines, capacity=64)
    bench = await start(dut, lines=lines, config=config)
    await bench.cycles(3000)
    begin_snoops = bench.model.stats["snoops"]
    counts = [len(accepts) for accepts in bench.ar_accepts]
    await bench.cycles(2000)
    rates = [(len(bench.ar_accepts[bank]) - counts[bank]) / 2000 for bank in (0, 1)]
    for bank, rate in enumerate(rates):
        # reported only: the requirement's target is for ReadShared and ReadUnique traffic
        bench.metric(f"throughput_with_snoops_lines_per_cycle_bank{bank}", f"{rate:.3f}", " none")
    expect(bench.model.stats["snoops"] > begin_snoops, "no snoops in the window")
    await bench.finish(60000)
