import os
import random

import cocotb

from common import expect, seed, top_test, watchdog
from env.channels import make_line
from env.l1_model import L1Config
from test_bypass import dma_traffic
from test_llc_bypass import WINDOW, WINDOW_SIZE, open_window
from test_llc_common import start_slice, start_slice_bypass

SCALE = float(os.environ.get("RWZ_DV_SCALE", "1"))
LLC_LINES = 2 * 1024 * 8


def pool(rng, sets, tags_per_set):
    """tags_per_set distinct lines in each of the given sets of both banks."""
    lines = []
    for set_index in sets:
        for bank in (0, 1):
            for tag in rng.sample(range(1, 1 << 12), tags_per_set):
                lines.append(make_line(bank, set_index, tag))
    rng.shuffle(lines)
    return lines


async def random_traffic(dut, lines, cycles, capacity=64, p_release=0.04, p_write=0.5, min_hit_share=None,
                         dma=True):
    """Core traffic on the lines and, with dma, random bursts in a window of 1,024 lines of their own."""
    config = L1Config(p_request=0.3, p_unique=0.4, p_clean_unique=0.3, p_release=p_release, p_access=0.4,
                      p_write=p_write, snp_ready=0.9, rsp_ready=0.9, srsp_delay=(0, 4), lines=lines,
                      capacity=capacity)
    if dma:
        bench, llc = await start_slice_bypass(dut, lines, config)
        await open_window(bench)
        bench.fill(WINDOW, WINDOW_SIZE)
        rng = random.Random(seed() * 67 + len(lines))
        begin = bench.cycle
        bursts = cocotb.start_soon(dma_traffic(bench, rng, [(WINDOW, WINDOW_SIZE)],
                                               lambda: bench.cycle - begin >= int(cycles * SCALE), bad=0.0))
    else:
        bench, llc = await start_slice(dut, lines, config)
    await bench.cycles(int(cycles * SCALE) // 2)
    half = await llc.counts()
    await bench.cycles(int(cycles * SCALE) // 2)
    end = await llc.counts()
    if dma:
        await bursts
        await bench.wait_bypass_idle(20000)
        expect(bench.byp_stats["writes"] > 20 and bench.byp_stats["reads"] > 20,
               f"too little DMA traffic {bench.byp_stats}")
    hits = sum(end[("hit", bank)] - half[("hit", bank)] for bank in (0, 1))
    misses = sum(end[("miss", bank)] - half[("miss", bank)] for bank in (0, 1))
    bench.log.info("second half: %d hits, %d misses, %s", hits, misses, bench.model.stats)
    llc.expect(hits + misses > 0, "no lookup was counted in the second half")
    if min_hit_share is not None:
        share = hits / max(1, hits + misses)
        llc.expect(share >= min_hit_share, f"hit share {share:.2f} in the second half on a footprint the slice "
                                           f"holds, expected at least {min_hit_share}")
    for l1 in bench.l1:
        l1.config.p_request = 0.0
        l1.config.p_release = 0.0
    await bench.drain()
    await llc.fw.maint("clean", "range", base=0, limit=(1 << 40) - 1, timeout=60000)
    await llc.finish(timeout=60000)


@cocotb.test()
@top_test
@watchdog(300000)
async def test_random_llc_fits(dut):
    rng = random.Random(seed() * 67 + 1)
    lines = pool(rng, range(0, 1024, 4), 6)
    await random_traffic(dut, lines, 12000, min_hit_share=0.5)


@cocotb.test()
@top_test
@watchdog(300000)
async def test_random_llc_overflow(dut):
    rng = random.Random(seed() * 67 + 2)
    lines = pool(rng, range(0, 1024, 8), 10)
    await random_traffic(dut, lines, 12000)


@cocotb.test()
@top_test
@watchdog(300000)
async def test_random_llc_far(dut):
    rng = random.Random(seed() * 67 + 3)
    lines = pool(rng, range(1024), 64)
    await random_traffic(dut, lines, 12000)


@cocotb.test()
@top_test
@watchdog(300000)
async def test_random_llc_small_footprint_writebacks(dut):
    rng = random.Random(seed() * 67 + 4)
    lines = pool(rng, range(0x40, 0x44), 12)
    await random_traffic(dut, lines, 10000, capacity=4, p_release=0.2, p_write=0.9, dma=False)
