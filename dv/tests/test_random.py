import os
import random

import cocotb

from common import seed, start, top_test
from env.channels import make_line
from env.l1_model import L1Config


def address_pool(rng, hot=4, crowded_sets=3, spread=384):
    """A few hot lines, sets with more lines than ways, and lines spread over both banks."""
    pool = [make_line(index & 1, 0x3F0, 0x10 + index) for index in range(hot)]
    for set_number in range(crowded_sets):
        pool += [make_line(set_number & 1, 0x140 + set_number, 0x900 + way) for way in range(24)]
    pool += [make_line(rng.randrange(2), rng.randrange(1024), rng.randrange(1, 1 << 12)) for _ in range(spread)]
    return list(dict.fromkeys(pool))


async def random_run(dut, run_seed, cycles=5000, memory_stall=0.2, snp_ready=0.7, rsp_ready=0.7, lines=None,
                     stall_start=0.0, srsp_delay=(0, 6)):
    rng = random.Random(run_seed)
    lines = lines or address_pool(rng)
    config = L1Config(p_request=0.25, p_unique=0.4, p_clean_unique=0.4, p_release=0.03, p_access=0.4,
                      snp_ready=snp_ready, rsp_ready=rsp_ready, srsp_delay=srsp_delay, lines=lines, capacity=48,
                      evict_e_with_data=0.5, stall_start=stall_start, beat_gap=0.3)
    bench = await start(dut, lines=lines, config=config)
    for bank, memory in enumerate(bench.mems):
        memory.backpressure(memory_stall, run_seed * 2 + bank)
    # RWZ_DV_SCALE lengthens the runs for soak testing outside the regular suite
    await bench.cycles(cycles * int(os.environ.get("RWZ_DV_SCALE", "1")))
    await bench.finish()
    stats = bench.model.stats
    bench.log.info("seed %d: %s", run_seed, stats)


@cocotb.test()
@top_test
async def test_random_seed_1(dut):
    await random_run(dut, 1 + 100 * (seed() - 1))


@cocotb.test()
@top_test
async def test_random_seed_2(dut):
    await random_run(dut, 2 + 100 * (seed() - 1))


@cocotb.test()
@top_test
async def test_random_seed_3(dut):
    await random_run(dut, 3 + 100 * (seed() - 1), snp_ready=0.4, rsp_ready=0.5, memory_stall=0.4)


@cocotb.test()
@top_test
async def test_random_hot_set(dut):
    """Two sets per bank get 40 lines each, so most misses evict and most evictions cross releases."""
    rng = random.Random(4 + 100 * (seed() - 1))
    lines = [make_line(bank, 0x2A0 + index, 0xA00 + way) for bank in (0, 1) for index in (0, 1) for way in range(40)]
    rng.shuffle(lines)
    await random_run(dut, 4 + 100 * (seed() - 1), cycles=4000, snp_ready=0.5, lines=lines)


@cocotb.test()
@top_test
async def test_random_private(dut):
    """Each core works on its own lines, so only capacity evictions and back-invalidations meet."""
    run_seed = 5 + 100 * (seed() - 1)
    rng = random.Random(run_seed)
    config = L1Config(p_request=0.4, p_unique=0.5, p_clean_unique=0.0, p_release=0.02, p_access=0.6,
                      snp_ready=0.7, rsp_ready=0.7, srsp_delay=(0, 6), capacity=40)
    pools = [[make_line(rng.randrange(2), rng.randrange(0x100), 0x1000 + 64 * core + index) for index in range(64)]
             for core in range(16)]
    bench = await start(dut, lines=[address for pool in pools for address in pool], config=config)
    for core, pool in enumerate(pools):
        bench.l1[core].config.lines = pool
    for bank, memory in enumerate(bench.mems):
        memory.backpressure(0.2, run_seed * 2 + bank)
    await bench.cycles(3000 * int(os.environ.get("RWZ_DV_SCALE", "1")))
    await bench.finish()


@cocotb.test()
@top_test
async def test_random_long_stalls(dut):
    """SNP and RSP ready drop for up to 200 cycles at a time and memory stalls half the time."""
    await random_run(dut, 6 + 100 * (seed() - 1), cycles=5000, memory_stall=0.5, snp_ready=0.8, rsp_ready=0.8,
                     stall_start=0.01, srsp_delay=(0, 30))
